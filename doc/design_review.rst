Design review
=============

Before design work started, the architecture was reviewed against the requirements by
reviewers who had no part in it. They worked concrete cases through it step by step and
recomputed its budgets, and every fault they could show was fixed in the architecture. A
second review of the revised plan found two more cases (S1 and S2 below), a code review of
the landed units found three more (C1 to C3), and the failing top-level cases gave three
more (F1 to F3), where the model and the design had not followed one rule. The reworked prep
and chest were read against the rates, the flushes and the latency chain by a reviewer who had
not written them, which gave P1 to P3. The checkers of the folded prep gave P4. The table keeps the result. Top-level cases are
named by their ``top_e2e`` scenario, and where a unit bench covers the case it is named too.
All of them are part of the test suite.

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
     - the payloads of signal_loss pass in both builds; the CFO and SCO of the cause-5
       records, taken from noise symbols, still differ from the model's
   * - F3
     - A weak false trigger times out, and its record carries the coarse CFO alone. The
       design summed about 55 products after the gain change, the model 128 before its
       falling edge, so the records differed by 2.5 to 4 kHz.
     - medium
     - The model sums the products from the settled gain to the falling edge, as the
       design does. A coarse-only record is held to a tolerance derived in the test plan
       from the span's standard deviation at 8 dB.
     - top_e2e.order and false_trigger_drain (both builds); model test_acquisition
     - order and false_trigger_drain pass in both builds. The weak record of
       false_trigger_drain lies 2.4 kHz (large) and 2.9 kHz (small) from the model's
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
     - Open. Before the fix the second packet's header failed with cause 8 (internal) in 6
       of 7 arrivals, after it in 2 of 7 (large build, 110 and 150 samples into the data, run
       one after the other in one simulation), and mimo passes unchanged. preempt_estimate
       still fails in both builds on the SINR of the preempted packet and on a few payload
       bytes of the second packet as well.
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
     - see C3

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

The reviewers also checked these and found them sound: the FD buffer peak (6 of 8 slots),
the window buffer depth, the FFT and detector throughput against the 216-cycle symbol, the
output buffer read rate, the coarse CFO range against 200 kHz in both modes, the slip spacing
at 40 ppm, the nesting of the cover matrix, and closing the add-compare-select, traceback and
cancellation loops at 60 MHz.
