Design review
=============

Before design work started, the architecture was reviewed against the requirements by
reviewers who had no part in it. They worked concrete cases through it step by step and
recomputed its budgets, and every fault they could show was fixed in the architecture. A
second review of the revised plan found two more cases (S1 and S2 below), a code review of
the landed units found three more (C1 to C3), and the failing top-level cases gave F1 to F15.
In F1 to F3, F8 and F13 the model and the design had not followed one rule, F4, F6, F7, F9,
F10 and F12 were faults of the design, F11 was both, F5 was the precision of the noise
variance between the chest and prep, F14 was a fault of the testbench and of the design, and
F15 was a fault of the design that the decoder change of F14 had already removed. The reworked prep
and chest were read against the rates, the flushes and the latency chain by a reviewer who had
not written them, which gave P1 to P3. The checkers of the folded prep gave P4. Lifting the
exclusions of the detector's re-arm proof gave R1, and the same work raised R2. A1 was a
fault of the acquisition bench's stimulus. The ``interferer_dc`` case gave I1 and I2, both
faults of the specification's rules. Tracing the packet after a preemption in the estimate
pass gave E1 to E3. Checking the model against the true clock offset after late detections
gave V1, a fault of the model, and the long sweep gave V2, a gap between the bench and the
model. A2 was a limit of the fine search's reach. Tracing the coarse span of a narrow-mode
packet gave V3, a fault of the model. Clipping in narrow mode, an old packet's boundary
during a preemption, a bench case that withholds record space and a transceiver offset that
moves with the gain gave G1 to G6. G1, G3 and G4 were faults of the specification's rules, G2
a fault of the stimulus, and G5 and G6 stay open. Reading the flush path of the demapper and
the deinterleaver gave D1, and tracing the stream-training flush and the detector's
small-build coverage gave D2 and D3, gaps of the tests. Tracing the SCO study's 39 dB packet
gave F15. The chest's own synthesis gave U1, a second look at E3 gave U2, and the store sizes
of the small build gave U3, all three in the design. Following the front end's NCO and
decimator in the model gave V4 and V5, playing narrow mode on both decimator phases gave A3,
a limit of the path rules, and a 3 dB packet whose payload CRC fails in the model and in the
design gave B1, a gap in the scoreboard's rules. A code review of the tree before its release
gave K1 to K10: the DC estimates at a mode change, the gain copy's reset value, a combinational
path through two units, flat ports beside interfaces, a module over the size limit, a bench that
did not replay, an untested disable, a mutant that does not build and the CI run time. Tracing
the record SCO of the cases that failed on it gave T1, a gap in the scoreboard's rules for a
fine boundary that sits on a tie. Faults of the receive path shown at the ports with legal
input gave H1 to H9, all faults of the design, and tracing the record of a packet closed by a
signal loss gave H10, a fault of the model. Reading prep's flush path again gave H11. Two
more receive-path faults shown at the ports, a packet detected after the DC estimates had
learned a signal that nobody followed and the tail's end against a plateau decision, gave H12
and H13, and the same packet when it is not followed to its end gave H14. A rewind after a
relearn, a start of the search in a loud signal that nobody follows and an enable after a
disable in a packet gave H15 to H17, all faults of the design, and a flush of a waiting chest
beat gave H18, a fault of the chest's checker. The table keeps the result. Top-level cases
are named by their ``top_e2e`` scenario, and where a unit bench covers the case it is named
too. All of them are part of the test suite.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 20 8

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
     - State
   * - 1
     - Packet A (4 streams, MCS 7, short guard) is still decoding when a false trigger B,
       detected 100 cycles after A ends, times out in acquisition. B's record is queued
       before A's, so A's payload is followed by B's record.
     - high
     - A packet table takes one entry per detection in detection order. Records that close
       early wait in record staging and enter the output buffer strictly in detection order.
     - top_e2e.order and top_e2e.false_trigger_drain (both builds); at unit level
       dv/tb/pkt_ctrl and dv/tb/outbuf (order)
     - unit tests, order and false_trigger_drain pass in both builds (see F1 and F3)
   * - 2
     - The host holds off for 2 ms while 64-byte packets arrive back to back. A separate
       16-record queue fills with only 1 KiB of the buffer used, and detection stops.
     - high
     - Records are stored with the payload in the 8 KiB buffer. Record space is reserved at
       detection, and detection is armed only while a table entry and record space are free.
     - top_e2e.stall_2ms, top_e2e.stall_8k and top_e2e.stall_full; at unit level
       dv/tb/outbuf (burst, stall)
     - unit tests, stall_8k, stall_2ms and stall_full pass in both builds
   * - 3
     - A packet 10 dB stronger arrives mid-payload. The abort sent the AGC back to the search
       gain and re-armed detection, so the stronger packet was lost in re-acquisition or
       detected twice.
     - high
     - The preempting plateau is the new packet's detection. The old tag is flushed and the
       AGC steps down from its current gain by the measured rise.
     - top_e2e.preempt (both builds), in the payload only; at unit level dv/tb/pkt_ctrl
     - unit tests and top_e2e.preempt pass
   * - 4
     - 4 streams, MCS 7, short guard, 4,095 bytes. With two deinterleaver buffers each swap
       costs the decoder 16 cycles, which gives 25.8 us latency, and a busy buffer aborted the
       packet.
     - high
     - Three buffers per stream with valid/ready to the detector. The deinterleaver is no
       longer an abort cause.
     - top_e2e.max_packet (large build); at unit level dv/tb/deint (no idle decoder cycle)
     - unit tests and top_e2e.max_packet pass
   * - 5
     - A one-symbol packet with 4 streams and the short guard. The tracker needed pilot
       channels that the estimator sent last, so the latency came to about 1,150 of the
       allowed 1,200 cycles.
     - high
     - The estimator sends the pilot subcarriers first, and prep takes one data subcarrier
       every 2 x N_ss cycles. The worst case is now about 920 cycles.
     - top_e2e.latency (both builds) and make latency
     - one and two streams within 20 us; three and four streams do not yet decode at the top
       level
   * - 6
     - MCS 7 at one decision per cycle. A survivor store in one 2-port macro gives two
       accesses per cycle, but a column write and the traceback need three to five.
     - high
     - The survivor store is banked for traceback, or register exchange is used, so one
       column write and the traceback reads fit in every cycle.
     - dv/tb/viterbi (rate23, rate34: 10,000 steps with no gap)
     - exists
   * - 7
     - A 1-stream beamformed packet from 4 antennas arrives 6 dB above the preamble on which
       the gain and FFT scale were set, so the ADC clips and the FFT overflows at 64-QAM.
     - medium
     - The AGC target leaves 6 dB of headroom, and training and data use the preamble's FFT
       exponent plus one (as settled in S1).
     - top_e2e.beamformed (both builds)
     - passes
   * - 8
     - A continuous tone 10 dB above the noise keeps the correlation high. Detection fires,
       times out, re-arms and fires again, about 100 records per ms.
     - medium
     - After an acquisition timeout detection re-arms only on a correlation fall or a power
       rise (refined in S2), and a plateau longer than the short training is rejected and
       counted.
     - top_e2e.tone (both builds); at unit level dv/tb/agc_det (tone)
     - unit tests and top_e2e.tone pass
   * - 9
     - The header result time of 520 cycles left out the front end and the header's tracker
       pass.
     - low
     - Corrected to about 620 cycles. The window buffer then holds about 125 of its 256
       samples since the end of S1.
     - top_e2e.short_guard (both builds)
     - passes in both builds
   * - S1
     - Choosing the FFT scale again on the first stream-training symbol. With two streams
       whose channel columns nearly cancel on one chain, S1 is weak there while S2 and the
       data add up, so a scale chosen on S1 is too fine and they overflow.
     - medium
     - The exponent is chosen once per packet on T1 over all enabled chains. T1, T2 and the
       header use it, training and data use it plus one, and the noise variance is scaled to
       match. S1 never chooses a scale.
     - top_e2e.cover_cancel (both builds); at unit level dv/tb/fft_win (level: exponent
       from T1 only)
     - unit tests and the small build of cover_cancel pass; the large build fails on the
       payload CRC of the 4-stream MCS 4 packet, whose SINR and SCO match the model's
   * - S2
     - A false trigger on noise is still in its acquisition window when a real packet starts.
       After the timeout detection waited for the correlation to fall, which happened only
       at the end of the real packet's short training, so that packet was lost.
     - high
     - During each detection we latch a correlation fall and a power rise beyond the
       preemption margin. If either is latched at the timeout, detection re-arms at once and
       may accept a plateau already in progress.
     - top_e2e.stray (both builds); at unit level dv/tb/agc_det (stray, stray_late) and the model's stray_trigger case
     - unit tests pass; stray fails in both builds on the SCO of one 3 dB packet (3.1 ppm
       off) and, with two chains, a timeout on seed 2
   * - C1
     - At 3 dB the plateau often qualifies late. Qualified 120 samples into the short
       training, the detection's gain change restarts the correlator, which is ready again
       only after the short training, so the coarse CFO came from an almost empty sum and
       the packet timed out.
     - high
     - The 128-sample CFO sum from before the gain change is held and added to the refilled
       one until the falling edge is found. Detections up to 150 samples into the short
       training decode, and later ones close with cause 1 and re-arm at once.
     - top_e2e.late_detect (both builds); at unit level dv/tb/sync (late, one_late)
     - unit tests and top_e2e.late_detect pass
   * - C2
     - After a stray trigger at 3 dB the real packet was lost on some seeds.
     - medium
     - The re-arm rule takes every packet in progress. The losses on seeds 1 to 24 came
       from the packet's own 3 dB statistics. A first path picked on noise well ahead of the
       peak, in the model and the design, is now limited to 4 samples ahead of it. A packet
       without a qualifying plateau, or whose matched-filter peak stays under its bound, is
       still lost, as listed with its seed in the sync unit note.
     - top_e2e.stray (both builds); at unit level dv/tb/sync (stray, small_stray) and the
       model's test_stray_trigger_seeds
     - unit tests pass, with seed 10 at two chains lost to the energy bound, which the model
       passes by 0.4%; stray fails as in S2

   * - F1
     - The model placed the T1 window 3 samples before its last single matched-filter output
       and took a boundary on one peak, the design 4 before its last significant pair after
       the 8-position energy bound. Four streams, short guard, 4,095 bytes at 40 dB: the
       windows differed by a sample and the design lost one byte. On the cover channel and at
       3 dB the SINR and SCO of the two differed.
     - high
     - One rule, the design's, in the microarchitecture and the sync unit note. The model
       now runs it on the same 1-bit filter with the same energy bound, and the sync bench
       takes its expected windows from the model. A backoff of 3 for a spread of 6 was tried
       again and left out, because it moves two-antenna windows by 2 for a one-position
       change of the last path.
     - top_e2e.latency, cover_cancel, stray and false_trigger_drain (both builds); sync (all
       cases, small_stray); model test_acquisition
     - latency, max_packet, order, false_trigger_drain, short_guard, back_to_back and the
       small build of cover_cancel pass, and sync passes in full. The large cover_cancel
       fails on a payload CRC after acquisition, stray as in S2, and the small build of mcs
       failed on the SCO of a 4-symbol packet whose first path sits at the fraction. The
       model found its falling edge at half the plateau's mean and the detector at half the
       detection set's level, so the coarse estimates and then the windows differed. The
       model now follows the detector and gives the design's window and an SCO of 142
       against 143. With that change mcs, smoke, high_snr, late_detect, order and latency
       pass in both builds and false_trigger_drain in the small build. The large
       false_trigger_drain fails on the coarse CFO of its timeout record (32 against -3,888),
       as it did before the change (against -3,445)
   * - F2
     - A packet loses its signal mid-payload. The design decodes on until the loss is
       declared, about 192 samples later, and delivers bytes decoded from noise, and the
       last clean byte can be wrong. The loss monitor also counted from the detection.
     - high
     - The monitor starts at the fine boundary. The Interface page gives which bytes of a
       signal-loss record are payload: those of the symbols that ended before the signal
       vanished, less the 6 bits the code ties to the next symbol. The record may carry
       more, up to the windows taken, and the model and the scoreboard follow that rule.
     - top_e2e.signal_loss (both builds); model test_events
     - the payloads of signal_loss pass in both builds; for the CFO and SCO of the cause-5
       records see F6
   * - F3
     - A weak false trigger times out, and its record carries the coarse CFO alone. In the
       large false_trigger_drain the design summed 76 products after the gain change and
       the model 84, from 32 sets after its own detection, so the records differed by
       4.7 kHz (32 against -3,888).
     - medium
     - One rule, on the ``dvr_agc_det`` page and for the record on the Interface page: the
       products from the settled gain to the falling edge, from set ``det_index`` + 38 to
       n_f - 16, at most 128 of them, plus the sum from before the detection's restart
       weighted by the gain step, as the design computes it. The model started its sum at
       ``det_index`` + 32 and restarted 3 sets earlier after a packet end, which put its
       detection of the weak packet 3 sets early. The test plan derives the coarse-only
       tolerance again for this span (2.7 kHz with four chains, 4.9 kHz with two).
     - top_e2e.order and false_trigger_drain (both builds); model test_events (the timeout
       CFO cases)
     - Closed. The model now follows the rule and restarts 19 sets after a packet's end, and
       order and false_trigger_drain pass in both builds. The large order's weak record
       gives 3,271 against the design's 3,248 (630 before). The other timeout records differ
       by up to 1,900 units, within tolerance. In the large false_trigger_drain the model's
       falling edge comes 1 set before the design's, so its span ends at 4,447 and gives -479
       against 32, where 4,448 gives 43
   * - F4
     - ``CTRL.CHAIN_MASK`` 1: a one-stream packet closed with cause 8 (internal) after two
       data symbols. The window unit sends a burst for every chain, and chain 1's burst
       arrived after chain 0 had completed the symbol's FD-buffer slot. It took a second
       slot for the same symbol, which never completed, so one slot was lost per symbol.
       Every mask without an odd-numbered chain (1, 4 and 5 in the large build, 1 in the
       small) lost slots in this way, because the second burst of each pipeline came after
       the slot was complete.
     - high
     - The FD buffer drops a disabled chain's burst whole at its first bin. It takes no
       slot, writes nothing and raises no overrun. The bound checker asserts it, and the
       proof lets disabled chains send bursts.
     - top_e2e.one_chain (both builds); fdbuf (traffic_mask_one, traffic_mask_pair,
       traffic_mask_small, flush_mask, overrun_mask, all of which failed before the fix)
     - fdbuf and the proof pass, and one_chain and every chain_mask case pass in both
       builds. The SCO of the small build's unsupported record in one_chain matched only
       after F9
   * - F5
     - Two streams, MCS 2, narrow mode at 40 dB (``top_e2e.mcs_streams``, small build):
       stream 1 reports an SINR code of 139 where the model gives 142. The record follows
       the SINR rule of the Interface page. The difference came from the noise variance
       that the chest sent to prep, whose LSB was 16 squared ``chan_t`` LSBs. The legacy
       value was 10 where the model's is 7.0 in the same units, about 40% above it from the
       design's own rounding noise at 40 dB. The estimate pass took a quarter of it for
       the training exponent, and 2.5 was rounded to 3 against the model's 1.75. Given 3,
       the model's prep returns 139.1, and given 2.5 it returns 140.4. The same rounding
       put three 4-stream packets of the SCO study (large build, 36 to 39 dB) 3 codes under
       the model on two streams.
     - medium
     - The noise variance goes from the chest to prep as a 16-bit mantissa with a signed
       7-bit exponent (``noise_t``), so it keeps the precision of the aligned sum at any
       level. The chest sends the rounded top half of its product ``m R`` with the
       exponent, and prep takes a 17-bit radicand for sigma and shifts the MSE and the
       denominator of the row stage by the exponent.
     - chest (the noise rule against the model on every packet), mimo and ``make quant``
       (rows bit-exact); top_e2e.mcs_streams, sco_part (both builds) and ``extra.py
       sco_study``
     - fixed. chest, mimo and ``make quant`` pass, with all 53,667 rows bit-exact. In the SCO
       study the design minus the model now runs from -2 to +1 codes where the large build
       had three packets at -3, and mcs_streams and sco_part pass in both builds but the
       record SCO of sco_part2_small (see Known issues). The mcs_streams packet of this row
       no longer fails before the change either, on today's stimulus
   * - F9
     - BPSK packets at +-40 ppm and +-200 kHz follow each other. At a detection the NCO kept
       the previous packet's frequency until the coarse update, which lands within about 3
       sets of the T1 start, so the first sets of T1 and the fine sum were turned 400 kHz
       off. The packets after a change of sign reported a record SINR 1.5 to 2.5 dB under
       the model's and a fine estimate 600 units off.
     - high
     - A detection returns the NCO to 0, and from about 8 sets later the NCO follows early
       estimates from the detector's running coarse sum until the coarse estimate replaces
       them. The fine sum leaves out the products whose older set came before the coarse
       update.
     - top_e2e.slip (both builds); sync (every case checks that the NCO is 0 after each
       detection and that the early estimate in force at the coarse update lies within
       twice the coarse tolerance of the applied offset)
     - slip passes in both builds. The sync checks fail on the earlier NCO behaviour (mp30
       and tx2_30, run by hand) and pass on the fixed one, with sync.small_tx4_30 still
       failing on a boundary (see the README's Known issues)
   * - F10
     - Short 3- and 4-stream packets at 40 dB report an SCO of 49 to 67 where the model gives
       -6 to 9. The fine correction reached the NCO in the middle of header symbol 0, after
       the legacy estimate had been taken at the coarse frequency, so header symbol 0 came 3
       to 8 degrees off. The tracker took that for a frequency error of 180 to 440 units,
       which then turned the four stream-training symbols against each other, and the
       measured timing of the data symbols followed the cover's four-symbol pattern.
     - high
     - The record SCO is the tracking loop's rate after the last tracked symbol, for model and
       design alike, with the window starts and steps given on the Interface page. The fine
       correction is held until the guard of header symbol 1 and comes with an NCO phase
       jump that keeps every later symbol at the legacy estimate's phase. The tracker
       predicts the phase of header symbol 0, which still runs at the coarse frequency, as
       112 samples of the fine correction.
     - top_e2e.mcs_streams, stray and make latency; track (large_1ss_fine, small_2ss_fine);
       fe (jump_large, jump_narrow, jump_small)
     - mcs_streams passes in both builds, and so does make latency in the large build with
       its 3-stream SCO. With the arrival in the long training the second packet of
       preempt_phases now matches the model's SCO (large build, run by hand). stray keeps
       one 3 dB SCO per build about 50 units from the model's, where both lie more than 30
       ppm from the true offset
   * - F11
     - A packet loses its signal mid-payload. The record's CFO and SCO came from the noise
       symbols tracked between the loss and its declaration and differed from the model's
       by up to 12,000 units of CFO and 13,000 of SCO.
     - medium
     - The Interface page takes a signal-loss record's SCO, SLIPS and tracked CFO from the
       last symbol reported before the power fell below the loss level for the run that
       closed the packet. The tracker holds its figures while the loss monitor counts.
     - top_e2e.signal_loss (both builds); track (large_4ss_hold)
     - fixed in the design and in the model (model test
       test_signal_loss_record_keeps_the_figures_from_before_the_loss, which fails on the
       model that took them at the close); signal_loss passes in both builds
   * - F12
     - Stray trigger at 3 dB with two chains, seed 2. The packet's plateau qualifies on the
       last set of its short training, and its falling edge lies inside the 45 sets in which
       the correlator refills after the detection's gain change. The detector took the edge
       at its first ready set, the coarse boundary came 30 sets late, out of the fine
       search's reach, and the packet closed with an acquisition timeout where the model
       decodes it.
     - medium
     - When the first ready set after the detection's gain change is already past the
       falling edge, the coarse boundary is placed 11 sets after the detection, which keeps
       the T2 search over short trainings that ended from 46 sets after the detection to 9
       sets before it.
     - top_e2e.stray (small build); sync (small_stray_end, which failed before the fix, and
       the late cases)
     - small_stray_end and the sync and agc_det benches pass, and top_e2e.stray_small now
       decodes seed 2 with every field but the SCO (1,483 against 1,258, a 3 dB tracker
       figure). small_stray now acquires seed 2 one set late, where the NumPy rule puts it
       too, and fails its boundary window (listed in the README)
   * - C3
     - A stronger packet preempts a packet while the chest sends its estimate pass to prep.
       The chest drops the rest of the pass, so prep never sees its last subcarrier. Prep
       then took the next pass for the continuation of the cut one, and the next pass went
       out with the cut pass's legacy flag, while the store's row count went on from the cut
       pass's rows.
     - high
     - The legacy flag travels with every subcarrier through the prep pipeline, and the
       store's row count restarts on the first row of every pass (subcarrier 0, first QR
       step), which prep marks with ``wr_first``. The bound prep checker asserts that a pass
       starts at subcarrier 0 and runs in order within one tag.
     - top_e2e.preempt_estimate (both builds); mimo (both builds) for the rows
     - Closed. Before the fix the second packet's header failed with cause 8 (internal) in 6
       of 7 arrivals, after it in 2 of 7 (large build, 110 and 150 samples into the data, run
       one after the other in one simulation), and mimo passes unchanged. The second packet's
       channel matrices, rows and soft symbols are the same when the chest's abort is held
       off and the pass runs to its end, so the cut pass leaves nothing behind. The faults
       that remained were E1 to E3, and preempt_estimate passes in both builds since.
   * - P1
     - The reworked prep (rows and steps sized from the build parameters, pivot read back from
       the slot store) at four streams and one subcarrier every 8 cycles: the projection
       array of step k works 3 - k of 8 cycles in basic mode and 3 of 8 in beamformed mode,
       the update array 3 - k of 8 and never in beamformed mode, and the pivot scaling 1 of
       8, against at least half of the cycles that the area rule asks for.
     - high
     - The pivot scaling was folded to half a column per cycle. The QR steps of successive
       subcarriers then share one datapath on a fixed frame plan: one reciprocal square
       root, the pivot scaler busy on every cycle and two lanes of eight complex products,
       each busy on 6 of 8 cycles in both modes.
     - make synth SYN_TOPS=dvr_mimo_prep, mimo (rows bit-exact)
     - closed, the prep comes to 393,458 cells and 7.24 mm2
   * - P2
     - A four-stream basic pass followed by a one-stream pass: the shorter jobs of the new
       pass catch up with the old pass in the later steps, and the first subcarrier of the
       new pass must come at least 17 cycles after the last one of the old pass, where the
       input pacing guarantees 8.
     - low
     - None needed. A one-stream pass after a four-stream pass is the next packet's header
       pass, which starts only after that packet's long training is in the FD buffer, at
       least 960 cycles after its detection, and only one packet is on air at a time. Since
       the fold, prep takes a new stream count or mode only once it is empty, so passes of
       different plans never overlap.
     - dv/chk/dvr_mimo_prep_chk.sv (``a_drain``) in mimo and every top_e2e case
     - closed, the assertion has not fired
   * - P3
     - The reworked chest smooths one stream row per cycle through a reservation vector of
       rotator cycles, a raw hold register and a five-place output queue. A flush of the
       current tag in the middle of the smoothing pass must clear all three, and no chest
       bench case flushes a pass.
     - medium
     - The abort clears the reservation vector, the hold register, the window flags and the
       output queue (read in the RTL). A case that preempts a packet while its estimate
       pass runs is the test.
     - top_e2e.preempt_estimate (both builds)
     - closed, see C3
   * - F6
     - A stronger packet arrives 20 samples into the stream training of a two-stream packet.
       The flush finds nothing of the old tag in the deinterleavers, but the demapper still
       holds its first two header subcarriers, which open a symbol there. The next packet's
       header subcarriers continue that symbol from position 2, and the checker's
       ``a_last_position`` assertion fails at the 46th of them.
     - high
     - Every flush opens a drain window of 8 input cycles for its tag in the deinterleaver. A
       subcarrier of the tag that arrives in it is dropped together with the rest of its
       symbol. A parameter broadcast for the tag ends the drop, so that a stream that sees no
       other tag before the tag is used again keeps the new packet's first symbol.
     - top_e2e.preempt_phases (both builds); at unit level dv/tb/deint (late_flush)
     - late_flush failed before the fix and passes, and preempt_phases runs to the end in
       both builds, failing on F8 only
   * - F7
     - A packet with a good header is preempted before its first data symbol is detected. Its
       record carries the mean SINR of the header symbols, which the detector reports for the
       legacy rows in stream 0, as the SINR of stream 0 (122 in preempt_estimate, where the
       Interface page gives 0 until a data symbol is reported).
     - medium
     - Packet control takes ``sinr_mean`` only after a good header, and the header symbols'
       reports always come before the header result.
     - top_e2e.preempt_estimate (small build); at unit level dv/tb/pkt_ctrl (preemption in the
       training)
     - the pkt_ctrl case failed before the fix and passes in both builds. preempt_estimate
       reports SINR 0, which the model gives as well since F8
   * - F8
     - A packet is preempted after its header windows or its training windows were taken but
       before the results came. The model gave the record the header once both header
       windows ended before the preempting detection, and the estimate's SINR once every
       training window did. The design gives the header only when its result, about 620
       cycles after the last header sample, came no later than the close, and a SINR only
       once the detector finished a data symbol, as the Interface page asks.
     - medium
     - The model follows the Interface page. The page now gives the header's limit exactly:
       a close at least 620 cycles (207 samples, 103 in narrow mode) after the last header
       sample keeps the header. The stream SINR stays 0 until the first data symbol's mean
       has left the detector, 308 + 48 x N_ss cycles after that symbol's window.
     - model tests (test_preempt_before_payload, test_preempted_record_has_header_after_its_result,
       test_preempted_record_sinr_waits_for_the_detector, which failed on the model before);
       top_e2e.preempt_phases and preempt_estimate
     - preempt_phases passes in both builds. The preempted records of preempt_estimate match
       on their header and SINR, and the case still fails on C3's remaining faults
   * - R1
     - A preempting plateau qualifies, and the old packet's ``acq_timeout`` or ``air_done``
       comes in one of the cycles up to the detection's ``det_valid``, or ``CTRL.ENABLE``,
       ``CHAIN_MASK`` or ``NARROW`` changes there. The detector leaves the air while packet
       control takes the detection, so the next plateau comes as a detection without
       ``det_preempt``. Packet control leaves the earlier packet open without a boundary,
       where neither the timeout nor the watchdog closes it, and its entry and every record
       behind it wait until a restart. ``air_done`` in the cycle after ``det_valid``, from a
       close in that cycle, has the same effect.
     - high
     - A taken detection is on air from its decision, and closes from the decision up to
       ``det_valid``, and ``air_done`` one cycle later, belong to the replaced packet. A
       restart of the search drops a detection in flight, with ``det_valid`` and
       ``det_preempt`` gated by the search state of their own cycle. Packet control is
       unchanged.
     - dv/tb/agc_det (race_timeout, race_timeout_issue, race_done, race_done_after,
       race_mode, race_mode_decision), the ``dvr_agc_det`` proof without exclusions,
       ``a_on_air_with_packet`` and ``a_preempt_on_air`` in every top_e2e case
     - fixed. All six runs failed before the fix, on ``a_on_air_with_packet``,
       ``no_decision_in_restart`` or the bench's gain check, and pass after it
   * - R2
     - After a timeout with the latch set, the plateau in progress is taken only at the next
       set, and the pending take is cleared at that set even when it is not ready. A
       saturation step after the timeout would then lose the plateau.
     - low
     - None needed. The latch needs a ready set, and on air the correlator restarts only at a
       detection, which clears the latch, or at ``air_done`` or a restart of the search,
       which leave nothing pending. The set after the timeout is therefore ready, and a
       saturation step at it comes with the decision.
     - the ``dvr_agc_det`` proof, with the correlator's refill as its contract, and
       ``a_take_at_ready`` in dv/tb/agc_det and every top_e2e case
     - closed by the proof, the assertion has not fired
   * - F13
     - A one-chain unsupported record (one_chain, small build) had an SCO of -10 where the
       model gave -61, and three short 3- and 4-stream packets of mcs_streams (large build)
       and the mask-5 packet of chain_mask were about 3 ppm from the model. The model
       derotated T1 and T2 with the coarse and fine CFO. The chest's unit page has them
       enter the window buffer with the coarse estimate only, because the fine estimate
       joins the NCO during the header, about 194 sets after the coarse boundary, and the
       legacy estimate, which the tracker measures the header symbols against, is made from
       them like that.
     - low
     - The model derotates T1 and T2 with the coarse estimate alone and every later sample
       with both, the fine part's phase counted from the middle of T1 and T2, which is what
       the design's held fine correction, its NCO phase jump and the tracker's prediction of
       header symbol 0 amount to. A record's fine CFO counts from 213 samples after the T1
       start.
     - model test (test_long_training_sees_the_coarse_estimate_only, which failed on the
       model before); top_e2e.one_chain, mcs_streams and chain_mask
     - one_chain, mcs_streams and chain_mask pass in both builds. late_detect_large then
       failed on its record SCO, where the model gave 42 against the truth of 0 and the
       design 3, which V1 found and fixed in the model

   * - P4
     - Folded prep, a pass with more streams than the pass before it, which left the next
       free store address less than N_ss below the top: the first subcarrier's words ran
       past the top of the column and row stores and wrapped to the lowest addresses, which
       the next subcarrier then took while they were still live.
     - high
     - The base of a subcarrier starts again at 0 when its N_ss words would pass the top of
       the stores, checked with the subcarrier's own stream count.
     - top_e2e.mcs_streams (both builds), through ``a_no_overwrite`` and ``a_base_range`` of
       the prep checker
     - fixed, the large case failed on ``a_no_overwrite`` before the fix and now fails only
       on its listed record fields
   * - V1
     - A 1-stream MCS 4 packet detected 120 samples into its short training with no clock
       offset (late_detect, large build) had a record SCO of 3 where the model gave 42. The
       model's acquisition summed its coarse CFO from 32 samples after the detection to the
       falling edge, as if the detection had always restarted the correlator, and without
       the earlier sum, so it was left with 10 products and an error of 11 kHz. T1 and T2 see
       the coarse estimate only, and that residual turned the legacy estimate's pilots, which
       moved header symbol 0's drift error from 0.012 to 0.028 samples. Over 24 late takes of
       300-byte packets at 30 dB per stream count, the model's record SCO lay 2 to 17 ppm rms
       from the truth, against 1.4 to 3.1 ppm after the fix and 1.8 to 2.5 ppm for packets
       detected on time.
     - low
     - The model's acquisition takes its coarse CFO by the ``dvr_agc_det`` rule that timeout
       records already followed: from the first product after the last restart and its
       settling to set n_f - 16, with the sum held at a gain step's restart. The acquisition
       frequency keeps its value, because the fine estimate makes up the difference, but T1,
       T2 and the 1-bit search run at the new estimate.
     - model tests (test_late_detection_keeps_the_coarse_span,
       test_late_detect_record_sco, both failing before); top_e2e.late_detect and stray
     - late_detect and the large build of stray pass. The narrow-mode MCS 5 packet of
       top_e2e.mcs (small build) now fails, because the new estimate moves the model's 1-bit
       boundary off a tie (listed in the README, see V3)
   * - V2
     - In ``make sweep`` (mcs_full) two narrow-mode 100-byte packets per build reported an SCO
       34 to 67 units above the model's, and the 16 narrow-mode 100-byte packets of each build
       lay 13 to 14 units above it on average. The model decimates on the even input samples
       of a capture. The design's half-band counts its phase from the front end's restart,
       and the bench does not place the capture on that count, so the design decimated these
       captures on the odd samples and the 5-byte ones on the even samples.
     - low
     - The harness starts every narrow-mode wave an even number of sets after the front
       end's restart, which is the phase the model takes (the same change as F14).
     - top_e2e.mcs_full (both builds, outside CI)
     - fixed, ``make sweep`` passes in both builds. Before the change the model on the odd
       samples followed the design to 0.1 and -3.1 units on average (spread 4.4 and 8.5)

   * - V3
     - The narrow-mode MCS 5 packet of 64 bytes in top_e2e.mcs (small build), traced set by set
       against the model. The span and the gain step agreed (first product at ``det_index`` +
       35, last at n_f - 16, 7 dB), but the design's held sum covered sets ``det_index`` - 126
       to ``det_index`` + 1, as the AGC and detection page gives, while the model's ended a set
       earlier. The model dropped two sets in flight at the restart in narrow mode as well,
       where the correlator's pipeline holds one. For this packet the model gave 259 Hz where
       the rule gives 268 Hz.
     - low
     - The model drops one set at a narrow-mode restart. The estimates still differ (236 Hz in
       the design), because the model decimates with its own filter. The model's rule on the
       design's half-band output of the 12-bit capture gives the design's span and held sums
       within 0.4 and 3 Hz.
     - model test (test_held_sum_spans_the_sets_before_the_restart, whose narrow case failed
       before); top_e2e.mcs (small build)
     - fixed in the model. The packet still fails, on a tie of its 1-bit filter that follows the
       phase of the derotated sets and not the coarse estimate (listed in the README)

   * - A1
     - Stray trigger at 3 dB with two chains, seed 2 (``sync.small_stray`` and
       ``sync.small_stray_end``): the T1 window came 1 set after the true T1 start, where the
       model's acquisition puts it on the start. In ``sync.small_tx4_30`` two of six packets
       parted from the model's acquisition by 2 sets. The design applied the rule to the
       sets it was given, but the bench's front-end stand-in did not give what the front end
       gives. It turned each set with the NCO state 10 sets after its raw set, so every
       frequency change reached the unit 10 sets early, and it never cleared the NCO phase at
       a detection. The 1-bit filter is sensitive to the constant phase of the sets, and
       these boundaries sit on steps of the path rules.
     - medium
     - The stand-in follows the receiver. ``nco_freq`` and the phase jump pass one register,
       every detection clears the phase, each derotated set reaches the unit 7 cycles after
       its raw set, and the phase, sine and rounding are those of the front end's table. Run
       by hand beside ``dvr_fe`` in two of the cases, it gave every set bit for bit as the
       front end.
     - sync (every case)
     - small_stray and small_stray_end pass, and packet 1 of small_tx4_30 matches the model.
       Packet 2 of small_tx4_30 and a one-chain 3 dB packet of one_late130_3, which passed
       before, now part from the model's rule or the T1 window on the constant phase that
       the front end gives them (listed in the README). The other sync cases pass

   * - I1
     - interferer_dc, normal mode: a continuous OFDM interferer 6 dB under full scale clips
       at the search gain. The design took 3 or 4 detections on the interferer alone (cause
       1, gain 44 to 48) where the model has none, with and without the transceiver's DC
       offset. The front end learned its DC estimates only at the search gain, where the
       clipping interferer leaves tens of LSB of estimate noise, and held them at the gain 20
       dB lower, where that error and the unlearned offset were comparable with the
       interferer. The correlation there stood at about 0.6 against the threshold of 0.5. The
       model models neither DC removal nor the search AGC, so it did not depart. The
       specification's DC rule did.
     - high
     - The estimates learn at whatever gain the search holds. Every gain change pulses
       ``dc_relearn``, after which the estimates restart as a running mean (shift the bit
       length of the set count, up to K) once the settling hold ends, so an estimate always
       belongs to the gain in use. Holds on air, in the tail and after gain changes, and the
       rewind at detection, are unchanged.
     - top_e2e.interferer_dc (both builds), which also checks the mean of the DC-removed
       stream at the held gain (within 3 LSB against offsets of 30 to 60 LSB); dv/tb/fe
       (relearn_large and relearn_small, which without the relearn fail 17 sets after the
       step with an output 221 LSB from the model's)
     - fixed, interferer_dc passes in both builds with a mean of at most 1 LSB
   * - I2
     - interferer_dc: the AGC stepped the gain between the search gain, where the
       interferer clips, and 20 dB below 121 times (160 in the small build) in the capture.
       The specification returned every gain to the search gain 160 sets after the last
       change, so any continuous signal that clips at the search gain made it hunt, with a
       correlator restart and a settling hold at every change.
     - medium
     - After the 160 sets a gain below the search gain rises to the detection law's gain for
       the strongest chain's power (target level), at most the search gain, and only upwards.
       A gain above the search gain still returns to it. The model has no search AGC, so
       nothing there changed.
     - top_e2e.interferer_dc (21 gain changes in the large build, for 3 packets and the
       interferer's start and end); dv/tb/agc_det interferer and small_interferer, which
       check the number of changes and the held gain against the law on the capture's power
       (195 changes with the return to the search gain, 3 and 4 now)
     - fixed

   * - E1
     - A stronger packet preempts a packet 50 to 150 samples into its data
       (preempt_estimate). At the flush the window unit and the FFT still hold a burst of the
       flushed tag, which reaches the FD buffer after the flush. The buffer gave it a slot
       that no reader would release. When the burst completed, the tracker queued it and
       waited for pilot channels that its tag would never get, so the next packet's header
       was never tracked and its symbols overran the buffer (cause 8 at 110 and 150 samples,
       large build). When the burst did not complete, the slot stayed filling until the
       tag's next packet joined it with its own symbol of the same kind and index, which
       then carried part of the old packet's bins. The 50-sample case left such a slot, and
       the preempted packet of the 90-sample case, which came next under that tag, reported
       an SCO of 1,667 against the model's -12. The small build's 110-sample case took such
       a slot as well.
     - high
     - The FD buffer keeps every flushed tag closed until a fine boundary names it again, and
       drops each burst of a closed tag whole, so it takes no slot and writes no bin. The
       tag's next packet has its fine boundary at least 160 samples after its detection, long
       after the last burst of the flushed packet has left the FFT. ``dvr_rx`` hands the
       boundary event to the FD buffer, and its checker asserts the rule
       (``a_closed_tag_dropped``).
     - top_e2e.preempt_estimate (both builds); fdbuf (late_flush_large, late_flush_small,
       which send the symbol at the flush and the next one after it, and failed before the
       fix)
     - fixed, preempt_estimate passes in both builds
   * - E2
     - The packet after the preemption fails its payload CRC at the 70-sample arrival (large
       build, byte 2 is 0xb6 where the model gives 0x94) and the 90-sample one (small build,
       byte 11 is 0x63 where the model gives 0x23). The detector's soft symbols and SINR match
       the model's on every symbol, and the bytes stay the same when the whole back end is
       held in reset between the flush and the next packet's long training, so the aborted
       packet leaves nothing behind. The model decodes with full traceback, the design's
       decoders with a 64-step window, and the model with a 64-step window gives the
       design's bytes exactly. Ten dB above the first packet's tail these draws decode with
       full traceback only.

       After the window grew to 96 steps and V1 changed the model's coarse estimate, the search
       took the first draw at the 70-sample arrival (large build), whose byte 20 the design
       gives as 0x50 where the model gives 0x72. With the detector, demapper, decoders, header
       and payload units held in reset from the flush to the next fine boundary, the detector's
       soft symbols and SINR stay the same bit for bit and byte 20 stays 0x50. A receiver that
       starts 400 samples before the second packet gives 0x50 as well. Away from subcarrier 43,
       99 % of the soft symbols lie within 0.025 of the model's (unit-power scale), and the
       SINR within 0.08 dB. On subcarrier 43 the last choice of the sorted QR, between streams
       1 and 3, is a tie to 0.6 %. The design detects stream 3 first and the model stream 1,
       which swaps their SINR (4.2 and 11.2) and the decisions cancelled on that subcarrier in
       all 12 symbols. The model's demapper and decoders on the design's soft symbols give
       0x50. So does the model's own chain with column 3 of that subcarrier 1 % larger, which
       makes it take the design's order. The draw also fails in the model with the second
       packet 1 dB weaker.
     - low
     - The model's receiver takes a traceback depth, and preempt_estimate decodes with the
       design's window, now 96 steps, so its search redraws such stimuli. Every other
       scenario keeps full traceback. The search also requires the model to decode each
       draw with the second packet 1 dB weaker (the entry's ``margin``), which rejects draws
       that turn on a tie like the one above. The large build's arrivals take draws 0, 15,
       0, 0 and 3 (50 to 150 samples), and the small build's keep draw 0.
     - top_e2e.preempt_estimate (both builds)
     - closed
   * - E3
     - The next packet of the small build's 110-sample arrival is smoothed, and the tracker
       reads its first data symbol during the estimate pass. The FD buffer granted the
       tracker while the chest's last read of a smoothing step was waiting, and in the next
       cycle that step's rotator plan no longer fitted the reservations, so the chest withdrew
       the read and ``a_request_hold`` fired.
     - low
     - None in the design. A grant after the wait would land the step on rotator cycles that
       are already taken, and checking the plan for the longest wait (two cycles) slows a
       two-stream smoothing pass to one subcarrier every 6 cycles instead of 4. The FD buffer
       keeps nothing of a refused request, so the checker now allows exactly this withdrawal,
       and every other read still holds until its grant.
     - chest (contend_smooth_large, contend_smooth_small and contend_lowsnr_large, in which
       the tracker and detector ports each read on 40% of the cycles;
       contend_smooth_small failed on the assertion before); top_e2e.preempt_estimate (small
       build)
     - closed, and the withdrawal itself was removed by U2
   * - A2
     - One chain at 3 dB, packet 1 of ``sync.one_late130_3``, detected 143 sets into the
       short training. The coarse boundary came 18 sets late, so T2 sat 2 positions into the
       fine search, which ran from 20 before to 35 after the expected T2, and a window of
       header outputs further on had more energy. The boundary came 34 sets late, which
       loses the packet. The model's rule on the same sets gave the same boundary, and the
       true one at 28 of 32 constant phases.
     - medium
     - The search runs from 28 positions before to 35 after the expected T2 (64 positions,
       49 windows) in the specification, the model and the design. Its end stays, because a
       falling edge hidden by the refill puts the coarse boundary up to 31 sets early. A
       boundary near the start of the longer search has left the 64-set history of fine sums
       when the search ends, so the unit reads the fine sum whenever a window becomes the
       best one and holds it.
     - sync (one_late130_3, which failed before the fix, and every other case) with the new
       checker assertion ``fine_sum_live``; model test
       test_search_reaches_early_and_late_coarse_boundaries, which fails on the model before
       the fix; top_e2e.late_detect, stray_small, short_guard_large, latency_large and
       smoke_small; top_targets.detect_small
     - one_late130_3 passes, and one_late140_3 acquires its packet detected 151 sets into
       the short training, whose coarse boundary came 26 sets late, outside the earlier
       search. small_tx4_30 fails on its packet 2 as before (listed in the README). The
       top-level cases give what they give without the change: stray_small fails on its
       listed payload byte, and the others pass

   * - F14
     - latency_full, small build: the 2-stream, short-guard, narrow-mode MCS 7 packet of
       4,095 bytes failed its payload CRC (first wrong byte 291, and 222 wrong bits of
       stream 0 in 15 symbols). It followed a packet of the same mode with no front-end
       restart between them, so the idle air before it chose which of every two 20 MS/s
       samples the half-band decimator kept. On the other parity than the model's, the last
       path of T2 is not seen, the fine boundary lies 2 samples earlier, and the model fails
       the packet there as well. On the model's parity the design still lost 4 bits of
       stream 0 in symbol 73, which full traceback decodes from the same LLRs and a 64-step
       window does not.
     - high
     - The top-level harness starts a narrow-mode wave on an even set count from the front
       end's last restart, which is the parity the model decimates. The Viterbi window is
       96 steps instead of 64. That adds 32 cycles to the final traceback (101 of the 150
       allowed) and 2,048 survivor flops to each decoder.
     - top_e2e.narrow_mcs7_long_small (the last two packets of latency_full); at unit level
       viterbi.qam64_full_traceback, which fails with a 64-step window
     - fixed, narrow_mcs7_long_small failed at byte 291 before the harness change and at
       byte 3,992 before the decoder change, and passes with both. ``make latency`` passes
       in both builds
   * - D1
     - A packet is flushed while subcarriers of its tag wait in the demapper and the
       demapper's output is held, for example behind another tag's subcarrier for a stream
       whose deinterleaver is full. Each deinterleaver counted the 8-cycle drop window of F6
       in the cycles its own input was idle, so the window could end before the subcarriers
       came out, and a late one then opened a symbol that the next packet ran into. In the
       demap bench's ``flush`` case, run on the demapper before the fix, a subcarrier of tag 1
       left 27 cycles after its flush.
     - high
     - The demapper takes the flush and clears every stage that holds the tag, and a
       subcarrier of the tag on the deinterleaver's input in the flush cycle is taken and
       dropped there even into a full buffer. The drain window is gone, so no cycle count
       decides the drop. The demapper checker's ``a_flush_dropped`` assertion holds that
       nothing of a flushed tag leaves afterwards.
     - demap.flush (output held 9 to 40 cycles after each flush); deint.late_flush;
       ``make formal`` (dvr_deint); top_e2e.preempt_phases, preempt and preempt_estimate
       (both builds)
     - demap.flush failed before the fix and passes. The deinterleaver proof, its cover task
       and its planted fault give what they should, and the top-level cases pass
   * - D2
     - ``preempt_phases`` was meant to abort a packet in its stream training, but its arrival
       20 samples into the stream training of a two-stream packet is detected 65 samples
       later, 85 samples into the 160-sample training and before the header result, 207
       samples after the last header sample. The record rightly carries no header, so the
       harness counted the flush in acquisition and ``flushes.point.training`` was never hit.
       In normal mode with one or two streams the header result always comes after the stream
       training, so no such arrival can give a record with the header and no data symbol.
     - low
     - A fourth arrival, in narrow mode, where the header result comes 103 samples after the
       header and the training lasts 160 samples, comes 60 samples into the training. The
       model closes it 126 samples after the header (124 in the large build) with HDR_CRC_OK
       1 and DATA_SYMS 0. The generator stops unless the model's close lies at least 10
       samples from the header result and from the data, and the harness compares the flush
       point shown by each record with the one the case asks for.
     - top_e2e.preempt_phases (both builds)
     - passes in both builds with the flush point in the training, and fails when the case
       asks for another point. ``flushes.point.training`` is hit in both builds
   * - D3
     - The small build's ``dvr_mimo_det`` reached 88.0% of its branches in ``make coverage``,
       below the 90% asked for, with 11 branches missed. Two are the spill scalers' loop in
       the row pipe, which has no iteration with two streams. Seven are the taken arms of
       ``if`` statements that return from a function (the subcarrier's frequency and FD bin,
       the limits of the chain sum, of the soft symbol and of the phasor), which Verilator
       never counts, although the subcarrier arms run on every symbol. One is the mean-SINR
       sum at a symbol's last row without an open symbol, which no input reaches.
     - low
     - The detector's functions set one result and override it in single-armed ``if``
       statements, which Verilator counts. The exclusion file takes a build in parentheses,
       and excludes the spill loop from the small build, the closed-symbol arm from both,
       and both phasor limits, which no angle reaches, with their reasons. The chain-sum
       limit is never reached by a test and is listed in the README.
     - mimo (both builds, with coverage)
     - all 28 ``mimo`` cases pass, and over them the unit has 97.7% of its branches in the
       small build and 97.8% in the large build, where only the two arms of the chain-sum
       limit are missed

   * - G1
     - interferer_dc, narrow mode: the continuous interferer clipped 691 captured samples in
       the large build and the AGC never stepped the gain down for it, as it does in normal
       mode. The AGC looked for full-scale codes in the decimated sets, where the half-band
       filter averages clipped peaks below full scale. In normal mode it looked at the
       DC-removed sets, where removing an offset moves a clipped code off the rail on one
       side.
     - medium
     - The front end raises a clip flag with every raw set from the codes as captured at 20
       MS/s, before DC removal, and in narrow mode over both captured sets of a decimated set
       (``raw_clip``). The AGC steps on that flag in both modes. ``CNT_SAT`` already counted
       the captured codes.
     - top_e2e.interferer_dc (both builds), which now needs a saturation step and 2,000 sets
       of the DC check in each mode, and its ``_slope`` runs; top_e2e.saturation and
       saturation_narrow, which count the steps per mode; fe (sat_large, sat_narrow,
       sat_small, sat_small_narrow, which check the flag of every raw set)
     - fixed, the narrow half of interferer_dc steps the gain down 7 times in each build
       (13 and 15 clipped samples), and the DC left at the held gain is at most 0.8 LSB on
       any rail in either mode
   * - G2
     - interferer_dc_small, narrow mode: after G1 the narrow half still had no set at a held
       gain below the search gain. The flat Rayleigh gains of that draw (seed 1151, two
       chains) put the interferer 13 and 20 dB under full scale, so it never clipped at the
       search gain and nothing could step the gain down.
     - low
     - Each half of the case takes the first seed (1150 or 1151, then 1,000 up) whose
       interferer comes within 6 dB of full scale on its strongest chain before the first
       packet. The small build's narrow half takes seed 2151, and the other three keep
       theirs.
     - top_e2e.interferer_dc_small, interferer_dc_slope_small
     - fixed
   * - G3
     - A packet 20 dB stronger arrives in the long training of another one, so that the old
       packet's fine boundary comes 2 cycles after the preempting decision, before its
       ``det_valid`` (preempt_loss). The boundary started the new packet's loss monitor ahead
       of the new packet's own long training. Packet control ignores ``signal_loss`` before a
       packet's boundary and the monitor pulses once per packet, so a loss counted that early
       would have hidden a later one.
     - low
     - A boundary from a taken decision up to its ``det_valid`` belongs to the packet that the
       detection replaces, as a close in those cycles does, and does not start the monitor.
       Acquisition starts the new packet's search at ``det_valid``, so no boundary of the new
       packet can come earlier.
     - top_e2e.preempt_loss (both builds), where the new packet then loses its signal half
       way through its payload and gives cause 5 as the model, and which fails on
       ``a_loss_own_boundary`` in the checker without the fix (large build); the
       ``dvr_agc_det`` proof, which fails at step 3 without the fix
     - fixed, preempt_loss passes in both builds
   * - G4
     - agc_det.lost: a detection lost for lack of record space at the start of an 11,280-set
       MCS 0 packet. Its tail ended about 1,300 sets into the packet, where the 32-set power
       of the data dipped 3 dB below the short training's level for 10 sets. The DC
       estimates would then learn the rest of the packet, and its end could give a second
       lost detection, which is what the tail is for.
     - medium
     - The tail of a lost detection ends only after 32 full sets in a row below the drop
       level. On the model's captures of 20 draws of that packet the longest dip ran to 16
       sets with four chains and 26 with one. The tails of a timeout or early close keep
       their single-set rule and the 4,096-set limit.
     - agc_det (lost, small_lost); top_e2e.stall_full_large
     - fixed, the tail ends 56 sets after the packet
   * - G5
     - saturation_narrow_small: the narrow-mode packet 50 dB over the target (+35 dBFS on one
       chain) clips through three saturation steps and is detected late in its short
       training. It decodes with every other field as the model, but reports an SCO of -29
       where the model gives 6, beyond the tolerance of 33. The same capture 50 dB weaker,
       taken with no saturation step, gives 8.
     - low
     - None yet. The model sees no clipping and has no search AGC, so it detects the packet
       early in the short training. With the first 100 or 110 sets of the short training
       replaced by noise, so that its own detection comes late, the model gives 14 and 37
       instead of 6, so the record SCO of this 17-symbol packet follows where its detection
       falls. The model needs the saturation steps to predict it.
     - top_e2e.saturation_narrow_small
     - open, listed in the README
   * - G6
     - saturation_offset: the saturation case with a static offset of up to 40 LSB on quiet
       air. The detector takes a plateau on the offset 185 cycles after the receiver is
       enabled, because the DC estimates start from 0 with a time constant of 128 sets and a
       DC component correlates perfectly at delay 16. The false trigger times out and the
       next one follows at the gain it left, so the records no longer match the model. An
       offset that only moves with the gain, 0 at the search gain, passes
       (saturation_slope).
     - medium
     - None yet. A fast start of the estimates after every restart, rewinds only to
       snapshots taken since it and a detector that ignores the first 16 sets after the
       enable made the case pass, but gave a false detection in the narrow-mode half of
       back_to_back_small, where a packet arrives 45 sets after a mode change and the
       first snapshot still carries about 0.26 LSB rms of estimate noise.
     - top_e2e.saturation_offset (both builds)
     - fixed by row K1, which keeps the estimates across mode changes
   * - F15
     - SCO study, small build: a 2-stream MCS 7 short-guard packet of 103 bytes at 39 dB
       failed its CRC-32 (byte 57 was 0xD0 where the model gives 0xD2), and the model
       decodes it. The FFT bins, the channel estimate and the rows follow the model to
       within the 12-bit quantization of the input (bins 0.3% rms, estimate 0.4% rms and
       0.9% on the worst subcarrier). On two subcarriers the model's soft symbol of the
       stream detected first lies close to a 64-QAM boundary (0.023 against 0, and 0.283
       against 0.309), and the design's estimate puts it on the other side. The stream
       detected after it is then cancelled with the wrong decision and carries saturated
       wrong LLRs at a post-detection SINR near 32 dB. The model's decoder with full traceback or a 96-step
       window decodes the design's LLRs, and a 64-step window gives the design's byte 57.
     - high
     - None beyond F14, whose 96-step window decodes the packet.
     - top_e2e.sco_draw (both builds), and sco_part2 holds the draw as well
     - fixed. sco_draw_small fails on a copy of the tree with a 64-step window (byte 57 is
       0xD0) and passes with 96 steps, and sco_draw_large passes
   * - U1
     - Unit synthesis of ``dvr_chest`` at the large-build parameters: the worst setup path
       ran from the training shift (``ltf_shift``) through the rounding and saturation of
       the cover removal, the smoothing rotator's input sum, a multiplier of the shared bank
       and the rotator's output sum into a smoothed row, 15.3 ns of the 16.7 ns period
       (slack 1.18 ns). The whole builds had their worst path there too (1.19 ns and
       1.22 ns).
     - medium
     - The cover sum of a subcarrier starts from the rounding term 2^s0 >> 1, and its last
       read writes the shifted and saturated estimate in place of the sum, so the estimate
       leaves a register. The arithmetic and the latency are unchanged (22 and 92 cycles to
       the 4th pilot, 40 cycles from the last sum read to the SNR report).
     - chest (every case, bit-exact against the integer rules); ``make synth
       SYN_TOPS=dvr_chest``
     - closed, worst setup slack of the unit 3.91 ns at the slow corner. The whole builds
       have not been synthesized again
   * - U2
     - The withdrawal of E3: when the FD buffer granted another reader while the last read
       of a smoothing step waited, and the step's plan would no longer fit, the chest
       dropped its request, against the rule that a raised request holds until it is taken.
     - low
     - The FD buffer has a ``chest_priority`` input. The chest sets it with a last read
       whose plan fits now but would not fit a cycle later, and the buffer grants that read
       at once as the chest's turn taken early. The round robin then passes over the chest
       once, so the tracker and the detector wait at most three cycles and the chest's other
       reads four. The chest no longer withdraws a read, and its checker is back to the
       plain rule.
     - chest (contend_last_large, contend_last_small and contend_last_lowsnr_large, in which
       the tracker and detector ports ask in every cycle in which the chest asks for
       priority, and the three ``contend`` cases); with the buffer's priority input tied
       low, all three ``contend_last`` cases fail on ``a_request_hold``. fdbuf
       (priority_large and priority_small, in which the chest reader asks for priority on
       30 % of its reads, with ``a_priority_granted`` and the new wait bounds of
       ``a_no_starvation``)
     - closed
   * - U3
     - In the small build the chest kept four training slots and their flags per tag and
       19-bit cover sums, sized for four streams.
     - low
     - The training records hold at most N_LTF of the build (4, or ``NUM_STREAMS`` up to
       two) and the cover sums 17 + log2 of the largest sum's terms (two or four) bits. The
       small build's records take 112 bits instead of 144 and its sums 144 instead of 152.
     - chest (random_small, smooth_small, lowsnr_small, contend_smooth_small and
       contend_last_small); ``make lint-large lint-small``
     - closed

   * - V4
     - Packet 2 of ``sync.small_tx4_30`` (2 chains, 4 transmit shifts, 30 dB) was placed 4
       sets ahead of T1, where the model's acquisition placed it 6 ahead. The narrow-mode MCS
       5 packet of top_e2e.mcs (small build) reported an SCO of 144 where the model gave 105.
       The model turned its capture at the coarse CFO from the first sample, while the front
       end clears the NCO phase at a detection and runs the early estimates until the coarse
       update. The searched sets then differed by a constant phase (0.017 of a turn in the
       first packet), and the 1-bit filter's path rules sat on a step that follows it.
     - low
     - The ``dvr_sync`` page gives the NCO phase set by set: phase 0 at set ``det_index`` +
       5 (+ 3 in narrow mode), early estimates from the detector's coarse sum up to set k -
       29 (k - 23) from set ``det_index`` + 14 (+ 8), the coarse estimate from n_f + 13
       (n_f + 7), as read from the bench's front-end stand-in. The model turns its capture by
       that phase for the search, the legacy estimate and the packet, and leaves the T1 sets
       before the coarse update out of its fine sum. The ``sync`` bench takes the model
       receiver's acquisition.
     - sync (every case); model test
       test_nco_runs_from_the_detection_through_the_early_estimates; top_e2e.mcs,
       stray, late_detect and mcs_streams (both builds)
     - fixed, small_tx4_30 and the small build of mcs pass, and every other ``sync`` case
       and the top-level cases named pass as well
   * - V5
     - Narrow-mode coarse estimates of the model and the design differed by tens of hertz at
       30 dB (236 Hz in the design and 268 Hz in the model for the MCS 5 packet of top_e2e.mcs,
       small build), because the model decimated with its own 47-tap filter. The harness
       started every narrow-mode wave on the phase of the half-band that the model takes, so
       the other phase, which the transceiver can equally give, was never played.
     - medium
     - The model decimates with the front end's 39 taps in floating point, from the sample
       that each case names. Every case folder carries its phase, the harness starts the wave
       on it, CI scenarios alternate the phase over their narrow-mode packets, ``make sweep``
       and ``make latency`` play every narrow-mode packet on both, and the cover point
       ``decoded.decimation`` counts decoded packets on each phase.
     - top_e2e.mcs, short_guard, mcs_streams and saturation (both builds, both phases),
       narrow_mcs7_long_second_small, mcs_full (``make sweep``); model tests test_decimator_is_the_front_end_half_band
       and test_decimator_keeps_the_named_phase
     - fixed, ``make sweep`` passes in both builds with 192 cases each. The large build of
       short_guard now fails on a tie of its first path on the second phase (listed in the
       README)
   * - A3
     - latency_full, small build: the 2-stream, short-guard, narrow-mode MCS 7 packet of
       4,095 bytes, played on the second half-band phase, failed its payload CRC in the model
       and in the design. The -4 copy of T2 fell between two positions (783 and 833), and the
       unshifted copy's pair (675) stayed under half of the largest pair (1,616), so no last
       path was found. The boundary lay 2 sets before the first path, and every data window
       took 2 more samples of the 8-sample guard.
     - high
     - A single output at half the window peak, at most 5 positions after the first path,
       counts as a last path with a backoff of 5, in the specification, the model and
       ``dvr_sync``. The boundary never passes the first path on it. In a NumPy run over 720
       windows it moved 2 narrow-mode windows from 6 to 5 sets ahead of T1 and no other.
     - top_e2e.narrow_mcs7_long_second_small (new, the same packets as narrow_mcs7_long on
       the second phase); sync (every case); ``make latency``
     - fixed, narrow_mcs7_long_second_small and narrow_mcs7_long_small pass, the model
       decodes the packet on both phases, and ``make latency`` passes in both builds with
       every narrow-mode packet on both phases (598 to 868 cycles)
   * - B1
     - ``top_e2e.stray_small``, seed 2: a 3 dB packet whose payload CRC fails in the model and
       in the design had byte 68 at 0x1D where the model gave 0x4D. The model gives 0x1D as
       well with its boundary one sample earlier, which the 3 dB rules of ``dvr_sync`` allow,
       so the wrong bytes follow the window.
     - low
     - Where the model's payload CRC fails with cause 0, the design's must fail too and its
       record is held to the record tolerances, but the payload bytes are not compared
       (Test plan, Checks in every top-level test). Payloads stay bit-exact wherever the
       model's CRC passes.
     - top_e2e.stray (both builds)
     - fixed, stray_small passes
   * - K1
     - ``top_e2e.saturation_offset_large`` and ``_small``: with a static DC offset of up to 40
       LSB on every rail from the enable on, the detector took the offset as a plateau 185
       cycles after the enable. The DC estimates started from 0 at the full shift (a time
       constant of 128 sets), a DC residual correlates perfectly at delay 16, and each
       detection rewound the estimates to a snapshot from before they had converged. A mode or
       mask change cleared every estimate in the same way, so a packet soon after it met an
       unconverged estimate.
     - high
     - The estimates are kept across mode and mask changes and across a disable, and cleared
       only at reset and while their chain is off. A cleared estimate starts with the running-mean fast
       start of the relearn, and at its end both snapshots take it. Until then marks and
       rewinds pass the chain by, ``dvr_fe`` keeps ``dc_settled`` low in the raw interface,
       and ``dvr_agc_det`` takes no plateau. The correlator restarts when the flag rises.
     - top_e2e.saturation_offset and back_to_back (both builds); fe.startup (fast-start
       residual and settle timing) and fe.mode (estimates kept across a mode change), both
       failing on the earlier front end; bound checks that a rewind and a taken plateau come
       only with ``dc_settled``; top_e2e.disable (a packet 2 us after the enable is set
       again)
     - fixed, saturation_offset and back_to_back pass in both builds. A first version also
       cleared the estimates while the unit was disabled, and top_e2e.disable_large then gave
       a false record (cause 1) around the packet after the enable, because the fast start
       had learned part of its short training as offset
   * - K2
     - The receiver's copy of the gain index, used to pulse ``dc_relearn``, reset to 0 where
       the AGC's gain resets to 64. Every reset therefore looked like a gain change at the
       top level, and the DC estimates were held for the first 16 sets after the enable.
     - low
     - Both reset to ``GAIN_RESET`` in ``dvr_pkg``.
     - assertion ``relearn_on_change`` in ``dvr_rx_chk`` (no ``dc_relearn`` without a change
       of ``rf_gain``), in every top-level case; with the old reset value it fails
       top_e2e.smoke_small in its first cycle after reset
     - fixed
   * - K3
     - ``dvr_deint`` raised ``llr.ready`` for a subcarrier of a tag in the cycle of that tag's
       flush, so its ``ready`` went through the flush tag compare. Through the demapper's
       stage enables this reached the detector's FIFO pop in the same cycle, a combinational
       path from the flush port through two units' ready into a third unit's pop.
     - medium
     - ``llr.ready`` comes from the unit's own registers and the offered tag only (the fill
       buffer is free, or the tag is being dropped). A subcarrier of the flushed tag that
       waits on a full fill buffer in the flush cycle is no longer taken. The demapper drops
       it from its output register at that edge, as it already did whenever its output was
       held. Flushed tags are still dropped by tag wherever they are. The deinterleaver's
       checker lets a flush end a waiting input, and its proof lets the source drop one.
     - deint.ready_cone (Yosys walk of the combinational cones of ``dvr_deint``'s
       ``llr.ready`` and ``dvr_demap``'s ``soft_in.ready``, which must hold no flush input),
       deint.late_full (a flush-cycle subcarrier at a full buffer) and every other deint
       case; demap, mimo, viterbi; ``make formal`` task ``dvr_deint``; top_e2e.max_packet_large,
       latency, preempt_phases, preempt and mcs_streams (both builds)
     - fixed. On the earlier RTL ready_cone fails with both flush inputs in the cone of
       ``llr.ready`` and late_full fails because every flush-cycle subcarrier was taken. All
       named cases pass, and max_packet_large shows no idle decoder cycle in its 64-QAM blocks
       after their first symbol, at 856 cycles as before
   * - K4
     - ``raw_clip``, from ``dvr_fe`` to ``dvr_agc_det``, was a flat port beside the raw-sample
       interface, where the house rule carries every connection between units in an
       interface with modports.
     - low
     - ``dvr_raw_if`` carries the raw sets, the clip flag and ``dc_settled`` (K1) with
       ``src`` and ``dst`` modports. The derotated stream keeps ``dvr_sample_if``.
     - ``make lint``, ``make elab``; fe, agc_det, sync; the ``dvr_agc_det`` proof and cover
     - fixed for ``raw_clip``
   * - K5
     - The chest's priority request was a flat port beside the FD-buffer read interface
       (``fd_priority`` of ``dvr_chest`` into ``chest_priority`` of ``dvr_fdbuf``), where the
       house style carries every connection between units in an interface.
     - low
     - ``req_priority`` is a member of ``dvr_fdrd_if``. The chest drives it through the new
       ``priority_reader`` modport and the FD buffer reads it on its chest port through
       ``priority_buffer``. The tracker and the detector keep ``reader`` and ``buffer``,
       which leave it out, so nothing drives or reads it on their ports.
     - fdbuf (priority_large, priority_small and every other case), chest (contend_last_large,
       contend_last_small, contend_last_lowsnr_large and every other case), track, mimo,
       ``make formal`` task ``dvr_fdbuf``, ``make lint``, ``make elab``
     - fixed, all named cases pass, and lint and elaboration are clean in both builds and
       every unit
   * - K6
     - ``dvr_mimo_prep_qr`` had about 660 lines of logic, over the 600 or so at which a module
       is split.
     - low
     - The QR datapath is split along its stages into ``dvr_mimo_prep_qr_step`` (lists,
       starts, 1/sqrt, reads), ``dvr_mimo_prep_qr_store``, ``dvr_mimo_prep_qr_lanes`` (scaler,
       lanes, update) and ``dvr_mimo_prep_qr_rows``, with 73 to 254 lines of logic each, on
       the buses of ``dvr_mimo_prep_qr_if``. The top keeps the pass configuration and the
       input placement in 113 lines. The checker stays bound to the top, because its checks
       span the stages, and reaches into a stage for the signals that stay inside it. A
       register is driven onto the bus directly rather than copied to it, because every extra
       name of a flip-flop is a free state bit in the ``M056`` proof, which did not finish
       in 20 minutes with the copies.
     - mimo (all 28 cases, both builds), ``quant.py check``, top_e2e.smoke_large,
       top_e2e.mcs_streams_small, ``make lint``, ``make elab``, ``make equiv`` (``M056``),
       ``dv/mutants/run.py`` (``M053``, ``M061`` to ``M064``)
     - fixed, every output file of the 28 mimo cases is byte-identical to the run before the
       split, the integer model matches every row, ``M056`` is proved and the four other
       killed rows are still killed
   * - K7
     - The ``fdbuf`` bench was reported to check a different number of bins from run to run
       at one seed. Its six drawing processes (two pipeline drivers, three readers and the
       flush driver) took every draw, and the readers' ``shuffle()``, from the simulator's one
       shared generator. What each process drew therefore depended on the order in which the
       processes ran and on how many draws the others and the C++ library's shuffle had made,
       not on the seed alone.
     - low
     - Each drawing process has its own ``dvr_random`` stream, seeded from ``+seed`` (which
       ``gen.py`` takes as well) or else ``+verilator+seed``, and its process number. The
       shuffle is a Fisher-Yates on the reader's own stream, and the bench prints its seed.
     - fdbuf (all 16 cases)
     - fixed. Two runs of all 16 cases at seed 1 give the same counts, and seed 2 changes the
       count of bins checked in every case, as does ``+seed``. The difference between runs
       did not show on this tree before the change either, in two full runs, four parallel
       runs of five cases and a run with coverage, so the reported difference is not
       reproduced here
   * - K8
     - No top-level case cleared ``CTRL.ENABLE`` while a packet was in the receiver, so the
       record with cause 7, the drain of a packet past the air and the return to the search
       after the enable were seen in the ``pkt_ctrl`` bench alone.
     - medium
     - ``top_e2e.disable`` clears the enable in the short training, the long training, the
       header and the payload, and once while a packet drains, then sets it again and
       sends a packet 2 us later. The disabled records are held to the record table of the
       Interface page and to the model's record closed at the write, and the bench checks
       ``STATUS``, ``rf_gain`` and the re-arm time while the receiver is off and after it.
     - top_e2e.disable (both builds)
     - fixed. Both builds pass once the boundary tie of the payload close is judged by the
       rule of row T1
   * - K9
     - Mutant ``M063`` widens the lanes' step select to bits that do not exist. slang
       rejects the line, but Verilator builds it and reads the missing bits as 0, so the
       mutant survived with a waiver. A line that slang rejects is not a build of the design,
       which ``make lint`` would fail.
     - low
     - The row leaves the table, as a row whose mutant does not build. The mutant notes now
       say that a mutant builds when Verilator builds it and slang accepts it.
     - ``make mutants`` (the table no longer holds the row)
     - fixed
   * - K10
     - CI took 49 minutes on an idle 8-core machine against the half hour, with
       ``make test`` 20, ``make mutants`` 18 and ``make equiv`` 7.
     - medium
     - Every bench build compiled Verilator's run-time library again, which was more than
       half of a unit bench's build. The runner now compiles it once per set of switches and
       copies the objects into each build, and the binaries come out byte for byte as before.
       A parameter given at its default no longer makes a second binary. ``make test`` runs
       one case per core, starts the top-level builds first and queues a case only when its
       build is done. ``make mutants`` takes the unmutated runs from ``make test`` on the same
       sources, and a killed row stops at its first failing case. The equivalence proofs run
       every parameter set, both copies' reads and every split case at the same time. CI runs
       ``make -j3`` so that ``formal`` and ``equiv`` run beside ``test``.
     - the CI run's own time
     - fixed in the scripts. One run of every CI stage took 53 minutes on a machine that
       also ran a layout on four cores, a gate-level simulation and an offset run (``make
       test`` 37 minutes, ``make mutants`` 8, with ``formal`` and ``equiv`` beside ``test``).
       Its time on an idle machine has not been measured
   * - T1
     - ``top_e2e.short_guard_second_large`` and ``top_e2e.disable_small`` failed on the record
       SCO alone (44 against 8 and -80 against -121). A path test of the 1-bit matched filter
       lay within a few counts of its threshold, so the model on floating-point samples and
       the design on 12-bit sets placed T1 a sample apart, and a short packet's SCO moves by 2
       to 5 ppm per sample.
     - medium
     - The model takes a boundary as tied when a path test lies within three standard
       deviations of the spread measured between its sets and the design's (44, 60 and 55
       counts), and writes the packet's record for every other boundary that reversing one
       or two of the tests within the margins gives. The scoreboard holds the record to the candidate whose
       SCO is nearest, every field against that one record with the usual tolerances. No
       tolerance and no RTL changed (Test plan, Boundary ties).
     - top_e2e (every case), the model's ``test_tie.py``, ``model/tie_margin.py``
     - fixed, short_guard_second_large and disable_small pass on the candidate a sample away
       (SCO 46 and -82). sco_study_small, listed for a tie of the same kind, passes with
       every record within 2 ppm of the model's own. 80 of the 574 ``top_e2e`` records of
       the cases at that time carry a second candidate
   * - H1
     - A unit started on or queued a tag in the cycle that tag was flushed, or a flush undid
       another tag's work in its own cycle. The chest left ``ST_IDLE`` for a tag flushed in
       that cycle, read its freed T1 slot and took a same-cycle T1 completion into its order,
       and the tracker popped a flushed head into a job, so the next packet closed with cause
       8. In the tracker a flush also dropped another tag's pilot set completing in its cycle,
       hid another tag's T1 announced in it and undid a loop started on another tag in it.
       The detector could take a vector of a tag in its flush cycle, and the chest handed prep
       one beat of it.
     - high
     - The chest starts a pass only when its head tag is not flushed in the same cycle, keeps
       such a completion out of its order and withholds its output beat in the flush cycle.
       The tracker holds a head whose tag is flushed in that cycle, clears its pilot sets at
       T1 only and keeps a loop that starts in a flush cycle. The detector reader drops a head
       vector whose tag is flushed in that cycle. Read and found gating: the FD buffer
       (``flushed``, ``completing``, ``start_overrun``), the detector reader's queue and reads
       (``strobe_push``, ``slot_live``, ``job_flushed``), the detector core (``out_drop`` and
       its per-tag counts), the demapper, deinterleaver, payload and header units, the window
       readers, and packet control, which takes every event only while the tag is open and
       sends parameters and the fine boundary only before the close (its checker asserts
       both). Prep and the coefficient store have no flush input, and a flushed tag's rows are
       never read.
     - ``chest.flush_t1_*``, ``chest.flush_t2_*``, ``track.*_flush_pop``,
       ``track.*_t1_other_flush``, ``track.*_legacy_other_flush``, ``track.*_mimo_other_flush``,
       ``track.*_start_other_flush``, ``mimo.*_flush_take``, ``pkt_ctrl`` (after close),
       ``top_e2e.flush_chest``, ``top_e2e.flush_track_pop``
     - fixed. The chest, track and mimo cases and ``flush_track_pop`` fail on the old RTL and
       pass, and ``flush_chest`` passes in both builds. The older ``flush_track`` scenario does
       not show the fault
   * - H2
     - On a fixed two-path channel (strong paths 2 samples apart) the limiter's sidelobes
       paired up to half of the largest pair 6 samples after the first path, so the T1
       window started 2 samples after the first path and MCS 5 to 7 payloads failed at 38.6 dB.
     - high
     - A pair 5 or 6 after the first path counts as the last path only with an output at 9/16
       of the peak, or when every pair from 4 after the first path up to it passes, in the
       specification, the model and ``dvr_sync`` (``dvr_sync`` page, Fine timing).
     - ``sync.twopath``, ``sync.small_twopath``, ``top_e2e.two_path``
     - fixed. The sync cases fail on the old RTL and pass, and ``two_path`` passes in both
       builds. In the legacy study no window moved later
   * - H3
     - ``ACQ.WINDOW`` 0 hung the receiver, because the timeout fired only when a set's index
       equalled the deadline, which lies behind the first set acquisition takes.
     - high
     - The timeout fires at the first set at or past the deadline, so a window of 0 times out
       at once and the search restarts.
     - ``sync.window0``, ``sync.small_window0``, ``top_e2e.acq_window``
     - fixed, all fail on the old RTL and pass
   * - H4
     - A packet closed early by a header CRC failure ended its tail at one full set 3 dB
       below the locked level, or by age while its body was on air, so the DC estimates
       learned the body and every later packet gave two or three records. The same records
       followed a packet that was on air at an enable, at the end of reset or at a mode or
       mask change, which no tail follows. A detection on noise that timed out kept its tail,
       and the hold of the estimates, until the next detection.
     - high
     - Every tail ends only after 32 full sets in a row 3 dB below the locked level or within
       3 dB of a search floor learned on noise, and by age only when no set of it stood above
       both. Every start of the search with a known floor starts a tail of an unknown packet.
       The front end watches each chain's level from every start of its estimate and of the
       search, in blocks of 16 sets (held ones included), and clears the estimate and its
       snapshots when a block falls below an eighth of the largest learned block, 16 to 32
       sets after a body. A relearn that raises the gain keeps that level, and settled chains
       pause during another chain's fast start (``dvr_agc_det`` page, Packet tail;
       ``dvr_fe`` page, DC removal).
     - ``agc_det.tail_body``, ``agc_det.enable_body``, ``agc_det.mask_body``,
       ``agc_det.narrow_body``, ``agc_det.noise_tail`` (each with its ``small_`` run),
       ``fe.body_*``, ``fe.body_mask_*``, ``fe.body_hold_*``, ``fe.enable_body_*``,
       ``fe.relearn_body_*``, ``top_e2e.unfollowed_tail``, ``top_e2e.noise_tail``,
       ``top_e2e.on_air_enable``, ``top_e2e.on_air_mask``, ``top_e2e.on_air_narrow``,
       ``top_e2e.on_air_reset``
     - fixed. The unit cases fail on the old RTL and pass. The top-level cases fail on the old
       RTL and pass, but for ``on_air_narrow_small``, which passes on both
   * - H5
     - ``PKT.LOSS_THRESHOLD``, ``PKT.LOSS_TIME`` and ``PKT.PREEMPT_MARGIN`` written after a
       detection changed the monitors of the packet on air. ``ACQ.FINE_FRACTION`` was read
       live by ``dvr_sync`` in the same way.
     - medium
     - The three PKT fields are taken at the detection with the packet's snapshot, and the
       search's power-rise rule keeps the live margin. ``dvr_sync`` takes the fraction at the
       detection.
     - ``agc_det.live_pkt``, ``agc_det.small_live_pkt``, ``top_e2e.snapshot``
     - fixed, the cases fail on the old RTL and pass. The fraction has no case that fails
       before
   * - H6
     - A restart of the sample count (mask or mode change, disable) cleared the window unit's
       write index while the timer kept the packet's next window start in the old count until
       the flush two cycles later, so with a large count it queued a stale window and
       ``no_pending_overwrite`` failed. Windows already queued stayed in place while the
       writes began again at address 0 over them.
     - medium
     - The timer stops the packet in the first cycle of ``index_clear`` (no window, level pass
       or overrun), and the packet's queued windows are marked dead at once. The buffer
       address runs on across the restart, so windows of packets past the air are read
       intact, and the checker asserts it (``dvr_fft_win`` page, Count restart).
     - ``fft_win.restart_due_*``, ``fft_win.restart_queue_*``, ``top_e2e.restart_mask``,
       ``top_e2e.restart_narrow``, ``top_e2e.restart_disable``
     - fixed, all fail on the old RTL and pass
   * - H7
     - A flush dropped a raised slip request without its acknowledge, against
       ``a_request_held`` and ``slip_stable``.
     - medium
     - A raised request holds until ``slip_ack``. A flush only stops requests not yet raised,
       and only a count restart withdraws a raised one, in the cycle in which the front end
       restarts too. ``slip_stable`` is disabled during ``index_clear`` as ``a_request_held``
       is during the front end's restart.
     - ``fft_win.slip_flush_*``, ``top_e2e.slip_flush``
     - fixed, all fail on the old RTL and pass. The older ``slip_loss`` scenario does not show
       the fault
   * - H8
     - After a late detection the fine boundary reached the window unit up to 196 samples
       after its T1 start, past the checker's 192.
     - low
     - The largest age is 196 samples (search ends at the coarse boundary plus 194, then 12
       cycles to the window unit), and T1 and T2 are still read before they are overwritten.
       The checker takes that bound (``dvr_fft_win`` page).
     - ``fft_win.late_boundary_*``, ``top_e2e.late_chain_mask``
     - fixed in the checker. ``late_chain_mask`` no longer fires the assertion but fails on
       the re-detected packet's SINR (Known issues)
   * - H9
     - ``make synth`` timed the builds with ``rst_n`` false-pathed and passed on negative
       slack, and the area budget was counted on the synthesized netlist without the
       buffering that layout needs.
     - medium
     - The reset is timed with its input delays, hold is repaired before timing, a negative
       slack or an area miss fails ``make synth``, and the budget is checked on the timed
       netlist.
     - ``make synth``
     - fixed in the scripts. Both builds meet timing with the reset, and the large build
       misses the area budget (Known issues)
   * - H10
     - A signal-loss record's SCO differed between the design and the model (``flush_chest``
       0 against 34, 43 and 74, ``slip_loss_small`` 158 and 220 against 115 and 161). The
       design follows the Interface rule. The model placed every tracker report 284 cycles
       after its window, where the design reports data symbols 86 to 88 samples after their
       window (42 to 43 in narrow mode), header symbol 0 only after the fine boundary and the
       legacy estimate, and data symbol 0 after the MIMO estimate.
     - low
     - The Interface page gives these report times, and the model times each report by them.
       Where a span or one sample at the start of the loss run leaves the symbol open, it
       writes a candidate record for each symbol (Test plan, Boundary ties). No RTL changed.
     - ``top_e2e.flush_chest``, ``top_e2e.slip_loss``, the model's ``test_events.py``
     - fixed, the three failing cases pass in both builds
   * - H11
     - Prep has no flush input, so a packet that closes early (a cut pass, or a header failure
       after a full legacy pass) leaves ``wr_tag``, ``wr_legacy`` and ``rows_written`` of its
       last pass in the coefficient store. After acquisition timeouts a later packet can get
       the same tag, and its header vectors could match those legacy rows before its own
       legacy pass has written a row.
     - low
     - None needed, by a timing margin. The detector takes a header vector only after the
       tracker's phase for header symbol 0, which waits for the new legacy pilot set that the
       chest hands over 2 cycles before data beat 0. Counted from the fourth pilot beat, the
       new pass's first row is in the store at cycle 48 and the first header vector reaches
       the detector at cycle 56 (small build) or 64 (large), and FD-buffer waits can take at
       most 4 of those cycles (``dvr_mimo_prep`` page, Flushes). A cut MIMO pass is replaced
       by the packet's own legacy pass before any data vector.
     - ``a_rows_current`` (``dv/chk/dvr_rx_rows_chk.sv``) in every ``top_e2e`` and
       ``top_targets`` case
     - closed. The assertion holds in every case and fires when the first row is 9 cycles
       later in ``top_e2e.smoke_small``
   * - H12
     - A packet detected after the DC estimates had learned a signal that nobody followed
       left a detection on noise after its end. Its detection rewound the estimates to a
       snapshot that held that signal: the end of a fast start that ran over the packet's own
       short training (after an enable, a chain enable, a reset or a clear by the level
       watch), or an interferer, also across a mode or mask change in it. The estimates stayed
       held through the packet and the tail that followed it while the search ran on the
       residual, and a cause-1 record with an RSSI 10 to 15 dB over the noise came 53 to 156
       sets after the packet.
     - high
     - A packet that leaves the air at its end has no tail (``air_left`` from packet
       control), and the end of its time on air pulses ``dc_relearn``, so the estimates start
       again as a running mean on what follows the packet, whatever the snapshot held
       (Microarchitecture, Top-level connections; ``dvr_fe`` page, DC removal). H14 gives
       every other end of a packet the same relearn.
     - ``top_e2e.dc_enable``, ``top_e2e.dc_chain_enable``, ``top_e2e.dc_reset``,
       ``top_e2e.dc_watch_clear``, ``top_e2e.dc_interferer``, ``top_e2e.dc_narrow``,
       ``top_e2e.dc_mask``, ``agc_det.leave`` (with its ``small_`` run), ``pkt_ctrl``
       (``air_left``), ``no_tail_after_end``, ``relearn_on_change``
     - fixed. Every top-level case fails on the old RTL in both builds and passes, and so do
       the ``leave`` runs
   * - H13
     - The end of a tail restarted the correlator 32 quiet sets after the body, when the
       products of noise against the body's last sets could already have qualified a plateau
       on noise, and once the restart fell in the tick of that decision, against
       ``no_decision_in_restart``.
     - medium
     - The tail restarts nothing. A full set 3 dB under the highest one of the tail since its
       start, a gain change or the last such fall is the end of a body, and the search stays
       blind for 48 sets after it, the time those products stay in the sums: no plateau runs,
       qualifies or is taken (``dvr_agc_det`` page, Packet tail). ``no_decision_in_restart``
       is unchanged.
     - ``agc_det.tail_meet``, ``agc_det.tail_transient``, ``agc_det.tail_dip`` (each with its
       ``small_`` run)
     - fixed, all six fail on the old RTL and pass
   * - H14
     - After a packet that was not followed to its end (a header CRC failure, an unsupported
       header or a short training alone), whose detection had rewound the DC estimates to a
       snapshot that held a signal nobody followed (the packet's own short training learned
       by the fast start after an enable, or a noise burst), cause-1 records on noise
       followed. The estimates stayed held at the rewound value under the packet on air and
       its tail, so the residual qualified a plateau in the acquisition window of a short
       training alone or right after the blind time of a body's end (93 sets after the body
       with ``DET.PLATEAU`` 8), and they went on from that value after the tail.
     - high
     - The detector reports quiet air (``air_quiet``) once the summed power under a packet on
       air or a tail with a locked level is more than 12 dB under that level, and the
       receiver then ends the hold. The end of every hold that follows a rewind, by quiet air
       or with the packet's time on air or its tail, pulses ``dc_relearn``, so the estimates
       start again as a running mean on the quiet air whatever the snapshot held
       (Microarchitecture, Top-level connections; ``dvr_agc_det`` page, Quiet air; ``dvr_fe``
       page, DC removal). A tail that no detection started relearns nothing, and H17 gives a
       disable while the relearn is owed its rule.
     - ``top_e2e.dc_unfollowed``, ``top_e2e.dc_unfollowed_plateau``,
       ``top_e2e.dc_interferer_unfollowed``, the seven ``top_e2e.dc_after_`` scenarios,
       assertions ``relearn_on_change`` and ``relearn_after_packet`` (``dvr_rx_chk``),
       ``quiet_under_packet`` and ``quiet_cleared_at_take`` (detector checker)
     - fixed. All six runs fail on the old RTL, in 5 (small) and 4 (large) of 6 cases of
       ``dc_unfollowed``, 6 of 7 of ``dc_unfollowed_plateau`` and 4 and 6 of 16 of
       ``dc_interferer_unfollowed``. Five pass, and ``dc_unfollowed_large`` passes except
       case 3, a plateau of 8 sets on the body's partial sums after the close's return to
       the search gain (README, Known issues). The ``dc_after_`` scenarios, which add signal
       loss, disable and preemption to the ways of learning, failed in 27 of 144 cases on the
       old RTL and pass, except two cases of ``dc_after_mask_large`` whose expectation has no
       DC residual (README, Known issues)
   * - H15
     - After a packet whose detection had rewound the DC estimates to a value learned over its
       own short training, the relearn at the end of its hold did not stop the next
       detection from rewinding to that value. The snapshots kept it for up to 320 unheld
       sets after the relearn, a rewind in the cycle of the relearn won over it, the 16
       settling sets and the first set after them still carried it into the detector's sums,
       and a detection a few sets into the relearn held a mean of a few sets. Cause-1
       records on noise followed the packet every 594 sets, up to 9 dB over the noise.
     - high
     - A clear or a relearn makes the snapshots stale until its fast start of 64 unheld sets
       is done, and both snapshots then take the estimate. A rewind passes a stale estimate
       by, and a relearn in the same cycle wins. The set that a fast start begins with leaves
       as 0. The relearn at the end of a hold pulses ``dc_restart``, which restarts the
       detector's sums off the air, and again when its settling hold ends in narrow mode
       (Microarchitecture, Top-level connections; ``dvr_fe`` page, DC removal;
       ``dvr_agc_det`` page, Correlator).
     - ``fe.relearn_rewind``, ``fe.joint`` (large and small), ``top_e2e.dc_relearn``,
       ``top_e2e.dc_relearn_plateau``, assertions ``a_no_rewind_in_start`` and
       ``a_snapshots_at_start_end`` (front-end checker), ``dc_restart_ignores`` (detector
       checker)
     - partly fixed. Both ``fe`` cases fail on the old RTL and pass. In ``dc_relearn`` the
       repeated records are gone, and 5 of 60 draws fail in the small build (7 on the old
       RTL) and 2 of 60 in the large one (5 on the old RTL). Each of them starts with the
       same record as on the old RTL: a record on noise in both large-build draws and two
       small-build ones, and in the small build one at -41 dBFS, the body plateau of
       ``DET.PLATEAU`` 8 (README, Known issues) and a signal-loss close. The four records on
       noise come 520 to 3,130 sets after the relearn's fast start, on the full-shift
       estimate, with one chain. ``dc_relearn_plateau`` passes in
       both builds
   * - H16
     - A ``CTRL`` write that changes ``CTRL.CHAIN_MASK`` or ``CTRL.NARROW`` 24 to 192 sets
       into a burst 35 dB over the noise that the settled estimates learned starts the
       search, and its tail of an unknown packet held the estimates until the burst was
       long gone. The restart of the unit cleared the level watch's peak, and held blocks
       cannot raise it, so the fall never cleared the estimates, and the residual gave a
       cause-1 record 117 to 256 sets after the burst.
     - high
     - A restart of the unit keeps the peak of a running watch, as a relearn that raises the
       gain does, and every rewind ends the watch (``dvr_fe`` page, DC removal;
       Microarchitecture, Packet detection).
     - ``fe.watch_body`` (large and small), ``top_e2e.dc_burst_restart``
     - fixed. ``fe.watch_body`` fails on the old RTL and passes, and
       ``dc_burst_restart`` passes in both builds
   * - H17
     - After a disable during a packet whose detection had rewound the estimates, the
       estimates were cleared (``dc_forget``), so the enable waited 64 sets for a fast start
       and the detector's refill. A packet starting 40 sets before the enable was missed,
       and later ones were detected 45 to 95 sets later than after an idle disable.
     - high
     - The disable keeps the estimates. The relearn that the rewind owes comes when the
       search stops, and the search's tail of an unknown packet after the enable holds only
       settled estimates (``dc_loose``), so the relearn learns from the first sets after the
       enable with detection armed, and no rewound value or few-set mean stays in the raw
       stream through that tail. The same holds at a mode or mask change (Microarchitecture,
       Top-level connections; Interface, Front end; ``dvr_fe`` page, DC removal).
     - ``fe.loose`` (large and small), ``top_e2e.dc_reenable``,
       ``top_e2e.dc_after_chain_enable``, ``relearn_after_packet`` (``dvr_rx_chk``)
     - fixed. ``dc_reenable`` and the ``dc_after_`` scenarios pass in both builds. The
       packet that ``top_e2e.tail_meet`` cuts with a mask write is no longer detected again
       after its short training, because the relearn learns it (README, Known issues)
   * - H18
     - A flush of the chest's tag in the cycle after a channel-matrix beat waited for
       ``chmat.ready`` made ``a_chmat_hold`` fire, because the chest withholds the beat in its
       flush cycle (``chmat.valid`` is masked with ``abort``). A flush in the cycle of a
       smoothing step's planned last read or in one of the two after it made ``a_landing``
       fire, because the flush clears the read context or ``acc_ready`` and the step never
       lands.
     - low
     - None in the design, whose flush behaviour is the documented one (``dvr_chest`` page,
       Packet flow). ``a_chmat_hold`` now allows ``abort`` in the cycle after the wait, and
       ``a_landing`` only expects the landing when no flush comes in the plan cycle or the
       two after it. ``a_request_hold`` keeps the plain rule: a waiting read stays raised in
       the flush cycle and only goes a cycle later, when the chest is back in idle, and it
       held in every flush of a waiting read.
     - chest (flush_beat_large, flush_beat_small, flush_read_large, flush_read_small)
     - fixed. On the old checker the two beat cases fail on ``a_chmat_hold`` and the two
       read cases on ``a_landing``, and all four pass on the new one with every other chest
       case

The reviewers also checked these and found them sound: the FD buffer peak (6 of 8 slots),
the window buffer depth, the FFT and detector throughput against the 216-cycle symbol, the
output buffer read rate, the coarse CFO range against 200 kHz in both modes, the slip spacing
at 40 ppm, the nesting of the cover matrix, and closing the add-compare-select, traceback and
cancellation loops at 60 MHz.
