Microarchitecture
=================

Dover-RX takes up to four receive chains at 20 MS/s and returns each packet's payload and one
status record over AXI4-Stream. The whole design runs on one 60 MHz clock, which gives three
cycles per input sample set, and has one synchronous active-low reset. Two builds come from
one RTL through the top-level parameters ``NUM_CHAINS`` and ``NUM_STREAMS``: the large build
has 4 chains and 4 streams, the small build 2 and 2.

Samples move forward without backpressure up to the window buffer. From the FFT onwards,
units pass data over valid/ready interfaces, and the throughput budgets below make sure that
the sample side never has to wait. Units talk over SystemVerilog interfaces with modports,
and the top level has flat ports only.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 16 52 32

   * - Unit
     - Job
     - Output
   * - ``dvr_fe``
     - Per chain DC removal, saturation count and half-band decimation in narrow mode. Shared
       NCO and derotation. One-sample drop or insert.
     - Raw samples for AGC and detection, derotated samples for sync and the window buffer
   * - ``dvr_agc_det``
     - Per-chain power, common gain index with saturation recovery, RSSI. Delay-16 correlation
       normalized and summed over chains, plateau qualification. Power-rise and signal-loss
       monitors.
     - ``rf_gain``, detection, coarse boundary, coarse CFO correlation, preemption and
       signal-loss events
   * - ``dvr_sync``
     - Coarse CFO angle, fine CFO from T1 and T2, fine boundary from a 1-bit matched filter.
       One CORDIC.
     - NCO frequency, symbol boundary
   * - ``dvr_fft_win``
     - 256-sample circular window buffer per chain, symbol timer, window placement, slip
       timing, burst reads
     - 64-sample bursts tagged with packet, symbol kind and index, chain and slip count
   * - ``dvr_fft``
     - Radix-2^3 single-path delay feedback FFT with shift-add trivial twiddles and block
       scaling, one pipeline per two chains
     - Bins in bit-reversed order with the block exponent
   * - ``dvr_fdbuf``
     - Frequency-domain buffer, 8 slots of 64 bins per chain, slot ownership
     - Slot reads for chest, tracker and detector
   * - ``dvr_chest``
     - Legacy estimate and noise variance from T1 and T2, cover removal over the
       stream-training slots, SNR-chosen smoothing (off in beamformed mode). Pilot subcarriers
       first.
     - One channel matrix per subcarrier, noise variance, pilot channels
   * - ``dvr_mimo_prep``
     - Sorted QR with MMSE regularization (basic mode) or D^-2 M^H with ordering (beamformed
       mode) for the 48 data subcarriers
     - Coefficient rows: order, filter F, cancellation terms C, SINR
   * - ``dvr_mimo_det``
     - z = F y on NUM_CHAINS complex multipliers, common phase and SCO ramp, ordered
       cancellation with slicing, post-detection SINR
     - Soft symbols with SINR, mean SINR per stream
   * - ``dvr_track``
     - Pilot correlation weighted by pilot magnitude, one CORDIC, second-order loop, slip
       decisions
     - Phase and ramp per symbol, NCO correction, slip requests, CFO and SCO figures
   * - ``dvr_demap``
     - Piecewise-linear LLRs scaled by SINR, saturated to 5 bits
     - LLRs per stream
   * - ``dvr_deint``
     - Per-stream block deinterleaver with three buffers, depuncturing
     - One trellis step per cycle per stream
   * - ``dvr_viterbi``
     - 64-state radix-2 decoder, one decision per cycle, tail terminated
     - Decoded bits
   * - ``dvr_hdr``
     - Header field check, CRC-8, support check
     - Header result
   * - ``dvr_payload``
     - Stream merge, descrambling, CRC-32, byte packing
     - Payload words, CRC result
   * - ``dvr_pkt_ctrl``
     - Packet table, acquisition and symbol sequencing, timeouts, aborts and flushes, record
       assembly
     - Control, records
   * - ``dvr_outbuf``
     - 8 KiB buffer of payload and record beats, record staging, AXI4-Stream sequencer,
       truncation
     - ``m_axis_*``
   * - ``dvr_regs``
     - APB4 registers, configuration snapshot, counters, interrupt
     - Configuration, ``irq``

Shared blocks are ``dvr_cordic``, ``dvr_cmult``, ``dvr_fifo``, the RAM wrappers
``dvr_ram_1p`` and ``dvr_ram_2p``, and the reciprocal and reciprocal square root units. No unit
uses a divide operator on signals. The fixed-point formats, rounding and latency of each unit
are given in its own design note.

The header goes through the same back end as the data. The channel estimator hands the legacy
estimate to the prep unit as a one-stream channel, so the header is equalized by maximum-ratio
combining in the normal detector and decoded by the stream 0 Viterbi decoder. In beamformed
mode prep computes F = D^-2 M^H and the cancellation terms from M^H M in the chosen order, so
the detector datapath is the same in both modes. Pilot subcarriers are never equalized and go
to the tracker only.

Packet detection
----------------

While the receiver searches, the AGC starts from ``AGC.SEARCH_GAIN`` and steps down on
saturation, as the Interface page gives under Gain index. Detection runs a delay-16
autocorrelation on every enabled chain, sums it over chains and normalizes it by the summed
power. A plateau starts when this ratio rises to ``DET.THRESHOLD``/256 or above, and it
qualifies once it has lasted ``DET.PLATEAU`` samples. A qualified plateau is a detection if
detection is armed at that moment. On detection the AGC sets the gain that brings the
strongest enabled chain to ``AGC.TARGET`` dB below full scale, and locks it for the packet after
the 16 settling samples. The target includes 6 dB of headroom for beamformed data, which can arrive 6
dB above the preamble.

Detection is armed while all of these hold: ``CTRL.ENABLE`` is set, at least one chain is
enabled, no packet is on air, a packet table entry is free and the output buffer has room for
one more record beyond those already reserved. A qualified plateau while detection is held
only for lack of a table entry or record space is a lost detection, which is counted once per
plateau. The lost packet is never on air, so a lost detection outside a packet on air starts a
packet tail of its own. The DC estimates hold through it and are
rewound as at a detection, and the end of its body keeps the search blind for a while, so
that its end does not form a second plateau on noise.

A packet tail covers the rest of a packet that is on air but not followed, so that the DC
estimates do not learn it. Besides a lost detection, a tail starts at every acquisition
timeout or early close of the packet on air (every close but the packet leaving the air at
its end, which leaves nothing on air), and at every start of the search (an enable, a mode or
mask change, or the end of a DC fast start), because a packet may already be on air then.
The detector keeps a search floor, the summed power that it sees on noise, and a tail ends
once the summed power has stayed more than 3 dB below the packet's locked level, or within 3
dB of the floor, for 32 sets in a row. The tail of a false trigger on noise therefore ends 32
sets after its timeout, and the DC estimates are released after the settling hold that
follows it (Top-level connections). A set of a tail 3 dB under the highest set since the
tail started, the last gain change or the last such fall is the end of a body, and it keeps
the search blind for 48 sets: no plateau runs, qualifies or is taken. Otherwise the products
of noise against the body's last sets, which stay in the 32-set sums for 48 sets, would
qualify a plateau on noise. The floor is unknown until the search has seen 256
quiet sets after reset, and a fast start has to learn from whatever is on air, so the front
end watches the level of every chain from each start of its estimate and each start of the
search. A start of the search keeps the level that a running watch has seen, because the tail
that it starts holds the estimates for as long as the body lasts. The front end clears an
estimate whose input level falls by 18 dB, held sets included, and starts it again on what
follows. The clear comes 16 to 32 sets after the end of a body, before the estimate's residual
can qualify a plateau (``dvr_fe``, DC removal).

A plateau that stays above the threshold for more than 160 samples (the length of the short
training) is not a packet. Once it passes 160 samples it is counted as a rejected long plateau,
once, and no further detection is taken from it. A detection already taken from its start goes
on and closes as it will, which for a tone is usually an acquisition timeout. A power rise of
more than ``PKT.PREEMPT_MARGIN`` dB starts a new plateau, so a packet can still be found on top
of a tone.

Re-arming after an acquisition timeout follows one rule. During each detection, packet
detection latches whether the delay correlation fell below its threshold, or the power rose by
more than the preemption margin, since the detection. If either was latched when the
acquisition times out, detection re-arms at once and may accept a plateau already in
progress. Otherwise it re-arms only after the correlation falls below its threshold or the
power rises by more than the margin. A false trigger on noise therefore cannot hide a real
packet that starts during its acquisition window, and a continuous tone produces one record
and one rejected plateau instead of a record every few microseconds.

After an acquisition timeout the gain is unlocked but stays where it is, so a plateau
already in progress can be taken at its level, and the 160-sample rule of the AGC brings it
back towards the search gain if nothing qualifies. Below the search gain that rule raises the
gain only as far as the target level of the strongest chain allows, so a continuous
interferer that clips at the search gain holds the gain at one value instead of stepping it
down and up. When any other cause closes the packet on air,
detection re-arms within 2 us (unless ``CTRL.ENABLE`` was cleared). The AGC returns to the
search gain, and its 0.8 us of settling is part of that time. The correlator restarts at
that moment whether the gain changes or not, so no product pairs the packet with what follows
it. After a strong packet ends, such products normalized by the noise power alone would
otherwise form a plateau on noise. The end of a packet that is no longer followed after an
early close lies in its tail, whose blind time keeps that transient from qualifying (above).
The end of a preempted packet has no tail and can still give that transient and
a detection. That detection closes as a short training with nothing after it does (Packet
control), with cause 1, or with cause 2 or 5 when the check for T2 passes on noise.

Preemption
~~~~~~~~~~

A packet is on air from its detection until its header result is known and its last data sample
has entered the window buffer, or until it closes earlier. At most one packet is on air at a
time. While a packet is on air, the detector keeps running, and a qualified plateau whose power
is more than ``PKT.PREEMPT_MARGIN`` dB above the locked level preempts it. The old packet
closes with cause 4 (preempted) and keeps the bytes already written. The preempting plateau is
the new packet's detection, so the new packet takes its own table entry at once, and the AGC
steps down from its current gain by the measured rise instead of going back to the search gain.
If no table entry or record space is free, the plateau is a lost detection and the old packet
goes on. When the old packet closes for another cause while the preempting detection is being
issued, for example by its acquisition timeout, the new packet still goes on air, and the
detector stays on air with it.

A packet can also preempt its own earlier detection. When a detection before it has locked a
higher gain, the packet clips and its level is measured through the clipping, so it reads
low. The packet itself can then qualify again more than the margin above that level. The
earlier detection closes with cause 4 and no header, and each detection keeps its one record.

Acquisition
-----------

The coarse boundary is taken from the falling edge of the correlation average at the end of
the short training, and the coarse CFO from the phase of the short-training correlation,
which sums the delay-16 products from the settled gain after the detection to the falling
edge (at most 128). The fine CFO comes from the T1 and T2 correlation through the CORDIC.
The fine boundary comes from a 1-bit matched filter against T1, searched for the window of maximum energy, taking the
earliest position whose magnitude reaches ``ACQ.FINE_FRACTION``/16 of the peak and lies at
most 4 samples ahead of it. The last path is the latest pair of neighbouring outputs, at most
6 samples after the first path, whose sum reaches half of the window's largest pair. A pair
starting 5 or 6 samples after the first path must also hold an output at 9/16 of the peak, or
every pair from 4 samples after the first path up to it must pass as well, so that the
sidelobes of a strong first path do not count as a later copy. A single output at most 5
samples after the first path that reaches half of the peak is a later path too. The T1 window
starts at the latest of 2 samples before the first path, 4 before the last pair and 5 before
that single output.
The boundary is taken only when the energy of the filter output
over 8 consecutive samples shows T2, because with several transmit antennas the legacy cyclic
shifts split the peak over up to four copies. The reference model applies the same rule to
the same 1-bit filter. If no fine boundary is found within
``ACQ.WINDOW`` x 16 samples of the detection, the packet closes with cause 1 (acquisition
timeout).

A detection can come late in the short training, most often at low SNR, where the
correlation dips below the threshold and the plateau starts again. The detection's gain change
restarts the correlator, which is ready again about 45 samples later, so for a late detection
the falling edge is measured on a short, refilled sum. The coarse CFO keeps the 128-sample
correlation from before the gain change and adds the refilled part to it, which keeps its angle
valid however little of the short training follows the refill. That part was measured at the
old gain, so after the usual gain rise of a weak packet it carries almost no weight, and the
reference model uses it only when no product follows the settled gain. Detections up to 150
samples into the short training (10 before its end) decode. From about 151 samples on, the
refilled correlator sees the falling edge so late that the coarse boundary lands 26 or more
samples late, at the start of the fine search. The search can then miss T2, and the packet
closes with cause 1 at ``ACQ.WINDOW`` x 16 samples after the detection. The correlation fell
during that acquisition, so detection re-arms at once.

The matched-filter search runs from 28 samples before to 35 after the expected end of T1, so
every searched sample already carries the coarse frequency correction. Its start leaves room
for a coarse boundary up to about 25 samples late, from a late detection. A T2 at the very
start of the search would compete with many windows of header outputs after it, and at 3 dB
one of them can have more energy. Its end leaves room for a coarse boundary up to about 31
samples early, from a falling edge hidden by the correlator's refill. The search finishes
about 194 samples after the coarse boundary, during the header, when T1 lies about 164
samples back in the 256-sample window buffer. T1 and T2 are then read from the buffer.

Symbol timing and the window buffer
-----------------------------------

The window buffer places T1, T2, the two header symbols and the first stream-training symbol
(S1) without waiting, because their guard is always long. Later windows wait for the header
result, because the number of training symbols and the data guard depend on it. In normal
mode the header result arrives about 540 cycles (180 samples) after the last header sample,
when the buffer holds about 100 of its 256 samples since the end of S1. In narrow mode it
arrives about 490 cycles (82 samples) after the last header sample, just after the end of S1.

FFT scaling
~~~~~~~~~~~

The FFT scales every burst down by a block exponent. The exponent is chosen once per packet
from the long-training level, before T1 enters the FFT, and T1, T2 and the header use it. The
level is the energy of the first 32 samples of T1 on the strongest enabled chain, which by
Parseval sets the rms bin level, and the exponent keeps the rms T1 bin at or below 8192 x
2^exponent (the exact thresholds are given with the window unit). Stream
training and data use that exponent plus one, which halves every bin and gives 6 dB of headroom
for beamformed data and for stream-training covers that cancel on some chains. The noise
variance is scaled by 1/4 to match. The first stream-training symbol is never used to choose a
scale, because with two or more streams its cover can nearly cancel on a chain while the next
symbols add up there. An FFT burst whose bins still saturate is counted as an FFT overflow.

Estimation, detection and tracking
----------------------------------

For the header, the estimator first reads T1 and T2 once for the power sums, aligns their
phase, reports the SNR and sends the legacy estimate. From the last read of the sums to the SNR
report this runs on a fixed schedule, which the chest design note gives cycle by cycle.

The channel estimate for data starts when the last stream-training symbol is in the FD buffer
and the header result is known. The estimator removes the cover, optionally smooths across
subcarriers (only in basic mode, and only when its SNR estimate is below ``CHEST.SMOOTH_SNR``
dB), and sends the four pilot subcarriers first so that the tracker can measure the first
data symbol early. It then sends the 48 data subcarriers at one every 2 x N_ss cycles, and
prep writes one coefficient row per stream and subcarrier.

The detector starts a data symbol once the tracker has its phase, and may take a subcarrier
of the first data symbol as soon as prep has written its row. After that it runs at N_ss
cycles per subcarrier, which is 192 cycles per symbol with four streams. The training slots
are freed once the estimator has read them, and the FD buffer holds the data symbols that
arrive in the meantime.

The tracker reads a symbol's pilots as soon as the symbol is in the FD buffer, while the
detector still works on the previous symbol. It gives the detector a common phase and an SCO
ramp for that symbol and sends the loop's frequency state to the NCO. When the accumulated
timing drift passes half a sample, the tracker asks for a slip. The window unit executes it in
the next guard interval, and every later symbol carries the new slip count, so the ramp
always matches the samples in the window. At the switch from the legacy to the MIMO estimate
the loop keeps its frequency and restarts its phase from the new estimate.

Prep word widths
~~~~~~~~~~~~~~~~

Prep keeps its column entries in ``ENTRY_W`` = 24 bits with ``ENTRY_FRAC`` = 6 fraction bits,
its norms in ``NORM_W`` = 50 bits, the mantissas of its 1/sqrt, reciprocals and gains in
``MANT_W`` = 16 bits with ``EXPO_W`` = 8-bit exponents, and ``q`` in Q1.15
(``dvr_mimo_prep_pkg``). The integer part of an entry is a matter of range. A full-scale
column of four ``chan_t`` entries and sigma has a norm below 2^33.1 LSB squared, so
``r = q^H a`` and every updated entry stay below 2^17 LSB, and ``ENTRY_W`` = 18 +
``ENTRY_FRAC`` holds them without saturating. ``NORM_W`` = 2 x ``ENTRY_W`` + 2 then holds the
norm of eight rows of full-scale entries. The exponents are a matter of range too. The
reciprocal of the SINR denominator reaches 2^-39 and the leading-one position of a norm 49,
so 7 bits hold every exponent for any input. What is left to choose is the number of
fraction bits of an entry and the mantissa width, which ``q`` shares, because the pivot scaler
gives ``q`` ``MANT_W`` - 1 fraction bits.

We set them with a study on an integer model of prep, ``dv/tb/mimo/quant.py``, which
follows the RTL operation by operation, including ``dvr_rsqrt`` and ``dvr_recip`` with their
seed ROMs, and takes every width as a parameter. At today's widths it gives every row of the
28 cases of the ``mimo`` bench bit for bit (53,667 rows, compared with the rows the bench writes
to ``trace.txt``). The study draws 150 channels per case with 50 ns exponential multipath, two
streams on two chains and four on four, at 25, 30 and 35 dB SNR per chain, around the 10%
PER point of MCS 7 with all streams, which lies near 35 dB with four streams. Prep gets a
least-squares estimate with an error variance of sigma^2 / N_LTF, in ``chan_t`` at the level
the FFT exponent gives at the AGC target (data bins at 900 LSB rms per chain) and at 6 dB
below it, and the noise variance in its mantissa and exponent format. In beamformed mode the channel is
``U S`` of each subcarrier's SVD with 5% of random error, as after stale feedback. The
near-singular case sets the second column to (0.8 + 0.3j) times the first plus 0.03 of its
own draw on every subcarrier.

For every stream and subcarrier we compare the rows of the integer model with those of
``prep_basic`` or ``prep_beamformed`` of the reference model on the same inputs. Their
difference adds error power to the soft symbol, taken with the true channel and the earlier
decisions right, and we give it as a loss of post-detection SINR, 10 log10(1 + dMSE / MSE),
where MSE is the error of the floating-point rows. The rounding is independent of the
estimation error, so their cross term averages out and is left out. Where the integer rows
take another order, the whole errors of the two sets of rows are compared instead. Pairs whose
floating-point SINR is below 10 dB are left out, because they carry little of a 64-QAM code
word and a cancellation term there can pass the +-32 of the row format at any internal width.

The requirements allow 1.0 dB of implementation loss at 10% PER for MCS 7 with all streams,
and we give prep 0.1 dB of it. A set of widths is taken if, with all of them applied together,

- the mean loss stays at or below 0.05 dB in both builds and modes, on every channel, SNR and
  level,
- the 99th percentile stays at or below 0.1 dB on the multipath channels, and
- every case of the ``mimo`` bench still passes with its limits unchanged, run on a copy of the
  RTL at those widths.

Each width was first swept alone with the others at today's values, ``q`` taking the width of
``MANT_W``. The table gives the mean
and the 99th percentile of the loss in dB, the worst of the three SNRs, which is always 35 dB
(``make quant``). The wide row has 10 fraction bits and 20-bit mantissas inside prep and the
same row format, so it shows what the row format alone costs.

.. list-table:: SINR loss against the floating-point prep in dB, mean / 99th percentile
   :header-rows: 1
   :widths: 22 9 12 12 12 12 12 12

   * - Widths
     - Level
     - 2x2 basic
     - 2x2 beamformed
     - 2x2 near-singular
     - 4x4 basic
     - 4x4 beamformed
     - 4x4 near-singular
   * - Today
     - AGC target
     - 0.000 / 0.003
     - 0.000 / 0.002
     - 0.001 / 0.005
     - 0.001 / 0.005
     - 0.000 / 0.002
     - 0.002 / 0.018
   * - Today
     - 6 dB lower
     - 0.000 / 0.003
     - 0.000 / 0.002
     - 0.001 / 0.005
     - 0.001 / 0.005
     - 0.000 / 0.002
     - 0.003 / 0.030
   * - Wide
     - AGC target
     - 0.000 / 0.003
     - 0.000 / 0.002
     - 0.001 / 0.005
     - 0.001 / 0.005
     - 0.000 / 0.002
     - 0.001 / 0.005
   * - Wide
     - 6 dB lower
     - 0.000 / 0.003
     - 0.000 / 0.002
     - 0.001 / 0.005
     - 0.001 / 0.004
     - 0.000 / 0.002
     - 0.001 / 0.005
   * - ``ENTRY_FRAC`` 5
     - AGC target
     - 0.000 / 0.003
     - 0.000 / 0.002
     - 0.001 / 0.005
     - 0.001 / 0.005
     - 0.000 / 0.002
     - 0.003 / 0.030
   * - ``ENTRY_FRAC`` 4
     - AGC target
     - 0.000 / 0.003
     - 0.000 / 0.002
     - 0.001 / 0.006
     - 0.001 / 0.007
     - 0.000 / 0.002
     - 0.006 / 0.080
   * - ``ENTRY_FRAC`` 3
     - AGC target
     - 0.001 / 0.004
     - 0.000 / 0.002
     - 0.002 / 0.014
     - 0.003 / 0.023
     - 0.000 / 0.002
     - 0.020 / 0.294
   * - ``ENTRY_FRAC`` 2
     - AGC target
     - 0.001 / 0.012
     - 0.000 / 0.002
     - 0.003 / 0.039
     - 0.008 / 0.090
     - 0.000 / 0.002
     - 0.069 / 1.002
   * - ``MANT_W`` 15
     - AGC target
     - 0.000 / 0.003
     - 0.000 / 0.002
     - 0.001 / 0.005
     - 0.001 / 0.005
     - 0.000 / 0.002
     - 0.005 / 0.057
   * - ``MANT_W`` 14
     - AGC target
     - 0.001 / 0.005
     - 0.000 / 0.002
     - 0.002 / 0.009
     - 0.002 / 0.011
     - 0.000 / 0.002
     - 0.014 / 0.224
   * - ``MANT_W`` 13
     - AGC target
     - 0.002 / 0.017
     - 0.000 / 0.002
     - 0.004 / 0.027
     - 0.004 / 0.045
     - 0.000 / 0.002
     - 0.047 / 0.796
   * - ``MANT_W`` 12
     - AGC target
     - 0.005 / 0.071
     - 0.000 / 0.003
     - 0.012 / 0.125
     - 0.013 / 0.171
     - 0.000 / 0.002
     - 0.166 / 2.649
   * - Proposed
     - AGC target
     - 0.000 / 0.003
     - 0.000 / 0.002
     - 0.001 / 0.005
     - 0.001 / 0.005
     - 0.000 / 0.002
     - 0.003 / 0.030
   * - Proposed
     - 6 dB lower
     - 0.000 / 0.003
     - 0.000 / 0.002
     - 0.001 / 0.006
     - 0.001 / 0.006
     - 0.000 / 0.002
     - 0.006 / 0.085
   * - Loss budget only
     - AGC target
     - 0.001 / 0.005
     - 0.000 / 0.002
     - 0.002 / 0.010
     - 0.002 / 0.015
     - 0.000 / 0.002
     - 0.019 / 0.281
   * - Loss budget only
     - 6 dB lower
     - 0.001 / 0.007
     - 0.000 / 0.002
     - 0.002 / 0.022
     - 0.004 / 0.033
     - 0.000 / 0.002
     - 0.032 / 0.458

On the multipath channels today's widths lose at most 0.001 dB on average and 0.005 dB at the
99th percentile, about 0.1% of the 1.0 dB budget and no more than the row format alone costs.
Beamformed rows do not notice any of the widths, because ``M^H M`` of a beamformed channel is
nearly diagonal and little is cancelled. Against the loss budget alone, the entries and the
mantissa could each lose two bits. ``ENTRY_FRAC`` 4 with ``MANT_W`` 14 keeps the mean at or
below 0.004 dB and the 99th percentile at or below 0.033 dB on multipath even 6 dB below the
AGC target, and the mean at or below 0.032 dB on the near-singular channels, a third of the
prep's share. One bit less in either exceeds the 0.05 dB limit there, with 0.082 dB for
``ENTRY_FRAC`` 3 with ``MANT_W`` 14 and 0.064 dB for ``ENTRY_FRAC`` 4 with ``MANT_W`` 13.

Above the operating point the rounding weighs more, as the table below shows for 40 dB. On
multipath the mean loss of all three sets stays at or below 0.011 dB, and only the loss-budget
set exceeds 0.1 dB at the 99th percentile (0.113 dB, 6 dB below the AGC target). On the
near-singular channels the mean loss grows to 0.021 dB at today's widths, 0.052 dB with the
proposed set and 0.224 dB with the loss-budget set, 6 dB below the AGC target. These figures
come with the noise variance as a mantissa and exponent. With the former LSB of 16 squared
``chan_t`` LSBs the variance itself was coarse there, and the same three figures were 0.031,
0.071 and 0.296 dB.

.. list-table:: SINR loss at 40 dB in dB, mean / 99th percentile
   :header-rows: 1
   :widths: 22 9 12 12 12 12 12 12

   * - Widths
     - Level
     - 2x2 basic
     - 2x2 beamformed
     - 2x2 near-singular
     - 4x4 basic
     - 4x4 beamformed
     - 4x4 near-singular
   * - Today
     - AGC target
     - 0.001 / 0.010
     - 0.000 / 0.005
     - 0.006 / 0.068
     - 0.003 / 0.015
     - 0.000 / 0.004
     - 0.013 / 0.171
   * - Today
     - 6 dB lower
     - 0.001 / 0.010
     - 0.000 / 0.005
     - 0.007 / 0.101
     - 0.003 / 0.016
     - 0.000 / 0.003
     - 0.021 / 0.294
   * - Proposed
     - AGC target
     - 0.001 / 0.010
     - 0.000 / 0.005
     - 0.007 / 0.090
     - 0.004 / 0.016
     - 0.000 / 0.004
     - 0.021 / 0.306
   * - Proposed
     - 6 dB lower
     - 0.001 / 0.010
     - 0.001 / 0.005
     - 0.011 / 0.171
     - 0.005 / 0.022
     - 0.000 / 0.004
     - 0.052 / 0.747
   * - Loss budget only
     - AGC target
     - 0.003 / 0.017
     - 0.001 / 0.005
     - 0.046 / 1.070
     - 0.007 / 0.057
     - 0.000 / 0.004
     - 0.142 / 2.221
   * - Loss budget only
     - 6 dB lower
     - 0.003 / 0.023
     - 0.001 / 0.005
     - 0.061 / 1.356
     - 0.011 / 0.113
     - 0.001 / 0.004
     - 0.224 / 3.212

The near-singular channels set the limit, because there the rounding of the projections is
multiplied by the large cancellation terms. The bench's near-singular band, two columns
parallel to within 10^-3, binds hardest. Its soft-symbol rule (0.05 x (1 + ``|Re| + |Im|``),
see the Verification section of ``dvr_mimo_det``) is met at today's widths with the worst
error at 0.91 of the limit over the 28 cases. ``quant.py check`` gives these shares from the
integer rows with the detector in floating point. With ``MANT_W`` 15, and so ``q`` in Q1.14,
it puts three cases over the limit, and the loss-budget set nine. ``ENTRY_FRAC`` 5 alone
passes every case, with the worst error at 0.87 of the limit, and ``ENTRY_FRAC`` 4 alone
reaches 1.00 in one case. On the bench's stimulus from before the noise variance took a
mantissa and exponent, when the check gave 0.86 and 0.96 for these two, copies of the RTL at
``MANT_W`` 15 failed four large-build cases (three with ``ENTRY_FRAC`` 5 as well) and the
loss-budget copy nine, exactly the cases the check predicted then.

We therefore propose the widths below. The mantissa stays at 16 bits and the entries and norms
lose one bit of fraction each, which costs nothing measurable on multipath and at most 0.006
dB on average on the near-singular channels. The loss-budget set would also do for the
implementation-loss budget, but only with a looser near-singular rule in the bench.

.. list-table:: Word widths of prep
   :header-rows: 1
   :widths: 34 22 22 22

   * - Parameter of ``dvr_mimo_prep_pkg``
     - Today
     - Proposed
     - Loss budget only
   * - ``ENTRY_W``
     - 24
     - 23
     - 22
   * - ``ENTRY_FRAC``
     - 6
     - 5
     - 4
   * - ``NORM_W`` (fraction bits)
     - 50 (12)
     - 48 (10)
     - 46 (8)
   * - ``MANT_W``, and ``q``
     - 16, Q1.15
     - 16, Q1.15
     - 14, Q1.13
   * - ``EXPO_W``
     - 8
     - 7
     - 7

The RTL still has today's widths. A few constants of the row stage and the lanes hold only at
``MANT_W`` 16 and ``ENTRY_FRAC`` 6 and must be derived from the parameters when the widths
change. In ``dvr_mimo_prep_row`` the MSE shift of ``E + 2`` becomes
``E + 2 + UNBIAS_FRAC - MANT_W``, the SINR shift of 30 becomes
``2 x (MANT_W - 1) + NORM_FRAC - 12`` with its saturation test ``> 26`` becoming
``> NORM_FRAC + 14``, the 15 of the cancellation shift becomes ``MANT_W - 1`` and the filter
shift gains ``MANT_W - CH_W``. Note that the proposed set already needs the SINR shift,
because it moves ``NORM_FRAC`` to 10. ``q`` is a ``chan_t`` and
the lanes shift its products by ``CH_W - 1``, which matches only while ``MANT_W`` equals
``CH_W``, so a narrower mantissa also needs a ``q`` type of ``MANT_W`` bits. With these
changes a copy of the RTL at the proposed widths gave rows bit-exact with the integer model
in all 28 ``mimo`` cases and passed every one of them.

Synthesis of prep at the large-build parameters (``make synth SYN_TOPS=dvr_mimo_prep``, on
copies of the RTL with the widths and the derived constants) gives the figures below, the
first row being today's RTL. The proposed set saves 3,703 cells (0.9%) and 0.10 mm2, mostly in
the products of the lanes and the row stage. It keeps the 40 macros, because a column of 368
bits still fills 12 macros of 32 bits and a row word still 16. Its worst setup path is no
longer the residual of a beamformed step, and the slack grows to 7.0 ns. The loss-budget set
would save 36,571 cells (9.3%), 0.63 mm2 and 3 macros.

.. list-table:: Prep at the large-build parameters, synthesized
   :header-rows: 1
   :widths: 22 14 10 12 10 18 14

   * - Widths
     - Cells
     - mm2
     - Flops
     - Macros
     - Partial-product bits
     - Setup slack (ns)
   * - Today
     - 393,458
     - 7.24
     - 33,881
     - 40
     - 32,057
     - 4.6
   * - Proposed
     - 389,755
     - 7.14
     - 33,159
     - 40
     - 30,985
     - 7.0
   * - Loss budget only
     - 356,887
     - 6.61
     - 31,673
     - 37
     - 26,293
     - 7.1

Decoding
--------

The demapper scales piecewise-linear LLRs by the subcarrier's SINR and saturates them to 5
bits. The deinterleaver has three buffers per stream, so the detector can fill the next symbol
while the decoder reads the current one and the one after waits. It inserts zero LLRs at
punctured positions and feeds one trellis step per cycle with no gap between symbols. Each
stream has its own Viterbi decoder, whose survivor store is banked (or uses register exchange)
so that one decision column is written and the traceback reads are done every cycle. The
decoder gives each bit from the best path 96 steps after it, and the block's last 97 bits from
state 0. With 64 steps, rate-3/4 64-QAM lost bits that full traceback decodes from the same
LLRs (F14 in the design review).

The payload unit merges the streams' decoded bits in parser order, descrambles them, packs
bytes into 32-bit words and checks the CRC-32 over the whole LENGTH.

The demapper serves every stream, and ``dvr_llr_split`` deals its output to the stream's own
deinterleaver by the stream index. The stream 0 decoder carries the header first, so
``dvr_hdr_route`` sends its bits to the header unit from a packet's detection until the
header block's last bit, and to the payload unit after that. A flush of the tag also ends
the header phase. The bits that a decoder still sends for a flushed tag therefore go to the
payload unit, which drops bits of every tag whose parameters it does not hold.

Top-level connections
---------------------

A few signals are formed in ``dvr_rx`` itself. The NCO runs at the sum of the acquisition
frequency from ``dvr_sync`` and the tracking loop's ``nco_correction``, registered once. The
NCO phase and the tracker's correction are both cleared by a detection. Slips repeat or drop
derotated sets but never raw ones, so the sync unit's count runs ahead of the detector's by
the inserts less the drops since ``CTRL.ENABLE`` was set. The detection and coarse-boundary
indices are moved by that difference before they reach ``dvr_sync``, which would otherwise
search in the wrong place once the slips of earlier packets add up.

The DC estimates need care, because noise at the search gain is under 1 LSB rms and an
offset of 1 LSB already looks like a delay-16 correlation above the detection threshold. The
front end learns its estimates between packets at whatever gain the AGC holds, and every
gain change pulses ``dc_relearn``, after which the estimates start again as a running mean.
A relearn that raises the gain also raises ``dc_raise``, so that the front end's level watch
keeps the level that it saw before the change.
An estimate's error scales with the signal at the gain it was learned at, so an estimate kept
across a gain change would stand far above the noise or an interferer at the new gain. The
estimates are held while a packet is on air or in its tail (``tail_active`` from
``dvr_agc_det``, see Packet detection), and for 16 sets (the transceiver's
settling time) after every gain change and after the packet or its tail ends. Every detection
also pulses ``dc_rewind``, which returns each estimate to its older snapshot, taken one to two
snapshot periods earlier, since the estimator has already run over part of the short training.
That snapshot predates the short training when the estimate was learning noise before it. It
can also carry a signal that nobody followed shortly before the packet, several LSB away from
the noise's own offset, such as an interferer, a body that the search restarted in, or the
packet's own short training during a fast start after an enable, a chain enable, a clear by the
level watch or a reset. So a rewound value is kept only while its packet is there. The hold
ends as soon as ``dvr_agc_det`` reports quiet air (``air_quiet``, the summed power more than
12 dB under the packet's locked level) under a packet on air or its tail, with no settling
time, and otherwise two cycles after the last cycle with a packet on air or a tail, because a
close drops the packet from the air a cycle before its tail starts. The end of every hold that
follows a rewind pulses ``dc_relearn``, however the packet ended, and the estimates start again
as a running mean on what follows, whatever they held. A tail that no detection started (a
start of the search) relearns nothing.

A relearn, like a clear, starts an estimate afresh, and nothing from before it may come back.
Its snapshots are stale until its fast start of 64 unheld sets is done, and then both take the
estimate. A rewind passes a stale estimate by, and a relearn in the cycle of a rewind wins, so
no rewind after a relearn returns an estimate to a value from before it. The set that a fast
start begins with leaves the DC stage as 0. The relearn at the end of a hold also pulses
``dc_restart``, which restarts the detector's sums unless a packet is on air, and in narrow mode
``dc_restart`` pulses again when the relearn's settling hold ends. The detector ignores 16 sets
after every restart, which covers the settling hold, and the second pulse covers the 10 or so
raw sets over which the half-band filter spreads the held sets. No set with the discarded
estimate subtracted is therefore decided on. Under a packet on air only a rise over its locked
level is taken, which no residual can give, so the falling-edge search and the loss monitor
keep their sums there.

A disable, or a mode or mask change, during a packet ends the hold when the search stops, and
the relearn that the rewind owes comes then. The search's tail of an unknown packet that
follows holds only settled estimates (``dc_loose`` marks a hold that a packet tail alone
makes, with no rewind owed, as does a tail after a gain change whose hold quiet air had already
ended). A relearn therefore learns from the first sets after the enable or the
change, detection stays armed, and no few-set mean or discarded value stays in the raw stream
through that tail.

An offset belongs to the capture at a given gain and not to the mode, so the estimates are kept
across a change of ``CTRL.NARROW``, ``CTRL.CHAIN_MASK`` and ``CTRL.ENABLE``. They are cleared
only at reset, while their chain is off and when the signal they learned from after a start has
gone (Packet detection), and a cleared estimate starts as a running mean over its first 64 sets.
The settled chains pause while another chain makes that start. Until every enabled chain has
finished that start, the front end keeps ``dc_settled`` low in the raw interface, the estimates
take no snapshot and no rewind, and ``dvr_agc_det`` does not search, because a static offset
that is still being learned correlates at delay 16 as well as a short training does. A relearn
keeps ``dc_settled`` high, so that a packet whose short training clips is still detected after
the saturation steps that it causes.

The window unit's sample index is held at 0 while
``CTRL.ENABLE`` is clear, and detection and acquisition see the receiver as disabled, so that
all three set counts restart together and the boundary index names the same set in each. The
same happens for two cycles at every write that changes ``CTRL.NARROW`` or
``CTRL.CHAIN_MASK``, because the front end's restart then drops the sets in flight on its raw
and derotated paths, and the two paths do not hold the same number. The tracker gets the chest's pilot beats on a channel
interface of its own, because it takes every pilot beat and never stalls, while prep drops
them. The FD buffer, the chest and the header check take the chain mask from the packet's
snapshot, and the front end, AGC and acquisition take the live configuration. The window unit
and the FFTs still send a burst for every chain of the build, with zeros on disabled chains,
and the FD buffer drops those bursts.

Packet control
--------------

Packet control keeps a table of four packets in flight, indexed by a 2-bit tag that travels
with the packet's data through every unit. An entry is taken at detection, in detection
order, and holds the configuration snapshot taken in that cycle, the header fields and the
packet's record as it fills. The entry is freed when the record has entered the output buffer.
Every unit finishes one packet's data before it takes the next, so a new packet can be
acquired while the previous one drains, and a flush removes only the flushed tag's data.

A packet closes normally when its last byte has been checked. It closes early for one of the
causes below, and then its tag is flushed from every unit it has reached. A burst of the tag
that is still in the window unit or the FFT at the flush reaches the FD buffer afterwards, so
the buffer keeps a flushed tag closed until the fine boundary of the tag's next packet and
drops those bursts whole. The detector and the demapper drop what they hold of the tag in the
flush cycle, so nothing of it reaches a deinterleaver afterwards.

=====  ===================  ======================================================================  ==================
Cause  Name                 Raised when                                                             Payload sent
=====  ===================  ======================================================================  ==================
0      none                 the packet decoded to its end                                           all, with CRC flag
1      acquisition timeout  no fine boundary within ``ACQ.WINDOW`` x 16 samples of detection        none
2      header CRC           the header CRC-8 failed                                                 none
3      unsupported          the header names a mode this build or the snapshot cannot receive       none
4      preempted            a plateau more than the preemption margin stronger arrived on air       bytes written
5      signal lost          summed power stayed ``PKT.LOSS_THRESHOLD`` dB below the locked level    bytes written
                            for ``PKT.LOSS_TIME`` x 16 consecutive samples while on air
6      packet timeout       the watchdog expired (see below)                                        bytes written
7      disabled             ``CTRL.ENABLE`` was cleared, or ``CTRL.NARROW`` or ``CTRL.CHAIN_MASK``  bytes written
                            changed, while the packet was on air
8      internal             an FD buffer slot was not free when the FFT needed it                   bytes written
=====  ===================  ======================================================================  ==================

The signal-loss monitor runs from the fine boundary, so a short training with no long
training after it closes with cause 1. The fine boundary's check for T2 can still pass on
noise alone, at the rates the ``dvr_sync`` page gives under Fine timing. The monitor then
starts and the packet closes with cause 5, or with cause 2 when a header decoded from the
noise fails its CRC. For causes 4 to 8 the record counts
the payload bytes that reached the output buffer. That count depends on the decoder latency,
so a test accepts any whole-word prefix of the transmitted payload up to the bytes of the
data symbols that ended before the event. A signal loss is declared long after the signal
vanished, and the Interface page gives under Status record which of a signal-loss record's
bytes are payload.

Only the packet on air can close with causes 1 to 5 and 7. Packets that are past the air
and drain in the back end always finish, unless their watchdog or an internal error closes
them.

The watchdog starts at the fine boundary. Until the header result it expires
(288 + 80 x ``PKT.WATCHDOG_MARGIN``) sample periods plus 1,200 cycles after the fine boundary,
where 288 samples cover T1, T2 and the header. After the header result the limit becomes
(288 + 80 x N_LTF + N_SYM x symbol length + 80 x ``PKT.WATCHDOG_MARGIN``) sample periods plus
1,200 cycles. A sample period is 3 cycles in normal mode and 6 in narrow mode. A packet that
is still open at that point closes with cause 6, so no input sequence can hang the receiver.

Ordering and the output buffer
------------------------------

Every detection yields exactly one record, and records enter the output buffer strictly in
detection order. A record that closes early, for example an acquisition timeout behind a
packet that is still decoding, waits in record staging (four records) until the records ahead
of it are written. The stream carries, for each packet in detection order, its payload beats
and then its eight record words. No payload leaves for a header that failed its CRC or was
unsupported, because the payload unit only starts once the header result is good.

The output buffer holds 2,048 words of 32 bits. At detection 8 words are reserved for the
packet's record. A payload word is written only if at least 8 unreserved words remain after
it, so a full buffer never costs the next detection its record. When a payload word does not
fit, it and the rest of that packet's payload are dropped and the record is flagged truncated.
The next packet starts cleanly, because truncation is decided per word and per packet.

Budgets
-------

All figures are 60 MHz cycles for the large build with four streams. The budget column is the
plan, rebalanced where a unit's pipeline came out longer and the 20 us requirement still
holds. The measured column comes from each unit's own bench.

===========================  ========================================  =====================================  ======================================
Stage                        Throughput                                Latency budget after the input         Measured
===========================  ========================================  =====================================  ======================================
Front end                    one sample set per 3 cycles               30                                     11, or 20 in narrow mode (``fe``)
Window and FFT               128 cycles per symbol per pipeline        220 from a window's last sample        215 for training and data (``fft_win``)
                                                                       to its last bin
Tracker                      one symbol per symbol period              64                                     60 (``track``)
Chest, pilots                four beats first                          32, or 96 with smoothing               22, or 93 with the five-tap kernel
                                                                                                              (``chest``)
Chest and prep, data         one subcarrier per 2 x N_ss cycles        384 plus 125 of pipeline               last chest beat at 402 (483 with
                                                                                                              smoothing), prep 45 to 123 (``chest``,
                                                                                                              ``mimo``)
Detector and demapper        one stream row per cycle, 192 per symbol  24                                     20 (``mimo``)
Deinterleaver and Viterbi    one trellis step per cycle, no gap        150 for the final traceback            101 (``viterbi``)
Payload and output           one word per cycle                        30                                     not measured on its own
===========================  ========================================  =====================================  ======================================

Prep was planned at 40 cycles of pipeline and takes up to 123, because each QR step waits
for the norms of the step before it, then for the reciprocal square root of its pivot norm,
before it can project the others. The steps of successive subcarriers share one datapath on
a fixed plan within the 2 x N_ss cycle frame. With four basic streams a step starts 22
cycles after the one before it, so a subcarrier accepted in cycle 0 has its last row written
in cycle 123 (87 in beamformed mode, 45 with one stream), as the prep design note details.
The budget was moved to 125 instead of splitting the steps further, since the chain below
keeps more than 250 cycles of margin. A change of stream count or mode between two passes
waits until prep is empty, at most 107 cycles, which the hundreds of cycles between passes
absorb. Prep's rows, columns and steps are sized from ``NUM_CHAINS`` and ``NUM_STREAMS``,
so the small build has 4-row columns and two steps.

A data symbol with the short guard lasts 216 cycles. At MCS 7 each decoder then needs 216
steps per symbol and is busy on every cycle, so any gap in its input adds to the latency for
the rest of the packet. The worst case is a packet whose only data symbol directly follows the
training, with four streams and the short guard. Counted from its last sample, with the
measured unit figures, the chain runs as follows.

#. The last training slot completes 10 cycles after the data symbol's last sample (the two
   windows end 216 cycles apart and take the same 226 cycles through the front end and FFT).
   The header result of such a packet came long before, so the estimate pass starts at once.
#. The data symbol's bins are in the FD buffer at 226 and the tracker has its phase at 286.
#. The chest sends its last data beat at 412 (493 with smoothing), and prep writes the last
   row at 535 (616).
#. The detector follows prep row by row and ends at 555 (636).
#. The deinterleaver starts the symbol when its buffer is full, and the decoder takes its 216
   steps by 775 (856). The final traceback ends at 876 (957).
#. The last byte leaves at about 908 cycles (989 with smoothing), against the required 1,200.

A long packet gives the same figure, because the decoder keeps pace with the air from its
first symbol on. With one stream the estimate pass waits for the header result instead. The
packets that ``make latency`` measures, one to four streams in both builds, take between 598
and 868 cycles end to end, the longest being a four-stream packet of 105 bytes with the short
guard. The ``top_e2e.latency`` cases take 681 to 868 cycles in the large build and 682 to 736
in the small build, and ``top_e2e.max_packet`` 856. The 96-step Viterbi window added 32
cycles to each of them.

The FD buffer holds the four training slots until the estimate pass has read them, about 400
cycles after the last one. Two data symbols arrive in that time, so the buffer peaks at 6 of
its 8 slots, and the detector, at 192 cycles per symbol against 216 on the air, then catches
up. The window buffer holds the windows that wait for the header result for at most 301
cycles in normal mode (``fft_win``), well inside the 200 samples after which a window counts as stale.

Memories
--------

The RAMs sit behind ``dvr_ram_1p`` or ``dvr_ram_2p``. These hold a behavioral model for
simulation, and in synthesis they build an array from IHP SG13G2 SRAM macros when it has more
than 4,096 bits, or from 2,048 bits when the macros take less area than flops (see Common
blocks, RAM wrappers). SRAM outputs take about 7 ns at the slow corner, so they are registered
before further logic.

.. list-table::
   :header-rows: 1
   :widths: 22 24 24 30

   * - Store
     - Size in the large build
     - Macros, large build
     - Small build
   * - Correlator window line
     - 32 x 150 bits
     - 5 x 2P 64x32
     - 32 x 102 bits, 4 x 2P 64x32
   * - Correlator long line
     - 128 x 54 bits
     - 2 x 2P 256x32
     - the same
   * - Acquisition delay line
     - 64 x 96 bits
     - 3 x 2P 64x32
     - 64 x 48 bits, 2 x 2P 64x32
   * - Fine-sum history
     - 64 x 64 bits
     - 2 x 2P 64x32
     - the same
   * - Window buffer
     - 4 x 256 x 24 bits, one per chain
     - 4 x 2P 256x32
     - 2 chains, 2 x 2P 256x32
   * - FD buffer
     - 4 x 512 x 32 bits, one per chain, 8 slots of 64 bins
     - 4 x 2P 512x32
     - 2 chains, 2 x 2P 512x32
   * - Prep column store
     - 2 banks of 64 x 384 bits
     - 24 x 2P 64x32
     - 1 bank of 32 x 192 bits, 6 x 2P 64x32
   * - Prep row store
     - 64 x 493 bits
     - 16 x 2P 64x32
     - 32 x 331 bits, 11 x 2P 64x32
   * - Coefficient store
     - 192 x 280 bits, written by prep while the detector reads older rows
     - 9 x 2P 256x32
     - 96 x 152 bits, 5 x 2P 256x32
   * - Detector output FIFO
     - 48 x 63 bits
     - 2 x 2P 64x32
     - the same
   * - Deinterleaver
     - per stream, two banks of 72 x 30 bits holding three symbol buffers
     - 2 x 2P 256x32 per stream
     - the same per stream
   * - Survivor store
     - per decoder, register exchange
     - none, flops
     - the same
   * - Output buffer ring
     - 2,048 x 38 bits, payload and record beats
     - 6 x 2P 1024x16
     - the same
   * - Record staging
     - 4 x 256 bits, records that close before the packet ahead of them
     - none, flops
     - the same

Synthesis
---------

``make synth`` elaborates the design with the stock OpenROAD flow for the ``ihp-sg13g2``
platform, from ``syn/config.mk``, and then synthesizes it with its own step
(``syn/synth.py``) in place of the flow's. It builds the large and the small build of
``dvr_rx``, and ``SYN_TOPS=units`` builds every receive-path unit on its own at the
large-build parameters. Every module keeps its hierarchy. The elaborated design holds one
module per instance, so we first fold the instances whose text is the same, apart from the
numbering of generated names, into one module. The 64 add-compare-select instances of a
decoder become one module this way. Each remaining module is synthesized in its own
Yosys process, with the modules below it read as black boxes, and ``SYN_JOBS`` processes
(three by default) run at a time, the largest first. A process runs the coarse and fine
steps of ``synth`` with Booth multipliers and a carry-save tree, maps the flops and runs
ABC, which is what the flow itself does for a kept module. ABC runs the flow's area script
without its last steps, which buffer and size the gates (``syn/abc_map.script``). Timing
removes those buffers anyway, and on ``dvr_chest_smooth`` both scripts gave the same timed
netlist, with the same slack, while ABC ran 16 % faster. The module netlists are then joined into one netlist of the whole build. A process that is
killed from outside, for example by the out-of-memory killer of a shared machine, is
started again up to twice. With ``SYN_REUSE=1`` a module whose text, submodule ports and
settings have not changed is taken from the previous run.

Each netlist is timed with OpenSTA at the slow (1.08 V, 125 C) and fast (1.32 V, -40 C)
corners. Before timing we remove every buffer and rebuffer the netlist for a fanout of 16,
slew and capacitance without wires, as the floorplan step does. Without this, flop outputs
that fan out to thousands of loads show slacks of -30 ns and worse, which placement would
never produce. The reset is a synchronous data input and is timed like any other, with the
port's input delays. The clocks are still ideal at this point, but the SRAM macros' inputs
need more hold time than a flop's clock-to-output delay gives, so we repair hold without a
margin, as the layout flow does after its clock tree. ``make synth`` fails on negative setup
or hold slack at either corner.

The report of ``syn/report.py`` counts the cells of the synthesized netlist through the
hierarchy, every standard cell and SRAM macro included. It gives this count with and
without the few ``sg13g2_buf`` cells left by synthesis, and the count and area of the timed
netlist after rebuffering and hold repair. The area budget of the large build is checked on
the timed netlist, because it carries the buffering that layout needs, and a miss fails
``make synth``. Area is the Liberty cell area including
the macros. Flops are the ``sg13g2_dfrbp`` and ``sg13g2_sdf`` cells, and a latch fails the
report. A unit is an instance directly below the top, and its worst slacks are those of the
timing endpoints inside it. Multipliers are counted as the Yosys ``$mul`` cells after width
reduction and before Booth encoding, and their partial-product bits as the product of the
two operand widths. A section that cannot be read from the reports fails ``make synth``.

Every unit synthesized so far meets 60 MHz at the slow corner, so no pipeline needed
splitting. The tightest is the channel estimator with 1.1 ns of setup slack, on the path from
the cover removal's rounding through its shared multipliers into a smoothed row, because the
rotators take the first raw row of a step straight from the cover removal. Next is
``dvr_sync`` with 3.2 ns, on a path from the configuration input through a product, and the
folded ``dvr_mimo_prep`` with 4.6 ns, where the residual of a beamformed step takes the
square of ``r`` in the cycle it is added. All others keep at least 6 ns, the least being
the gain computation in ``dvr_agc_det`` (6.1 ns) and the detector's row pipeline (7.4 ns).
Hold is met at the fast corner except at the SRAM macro inputs, where the
0.31 ns hold time of the address and data pins is more than a flop and a buffer give. These
paths are fixed by the hold repair after clock tree synthesis.

The area figures of the synthesized netlists include the buffers that ABC inserts, which
are 30 % to 55 % of the cell area in the large units and are mostly replaced at placement.

Most of the remaining logic is multipliers that work in parallel. A registered 24 x 16
product maps to about 2,900 cells (0.031 mm2) with Booth encoding, and to 4,000 cells with
the flow's default shift-and-add array of Kogge-Stone adders. Counted in partial-product
bits before mapping, the large build held 257,000 before the QR step was reworked, and the
four QR step stages of ``dvr_mimo_prep`` held 166,000 of them, because each stage multiplies
all eight rows of a column by q for the projection and again for the update, in one cycle.
The channel estimator held 33,000, of which 25,000 were in the smoothing (the ramp rotation
of twelve entries and the mean of sixteen per beat). It now smooths one stream row per cycle
and shares one bank of twelve multipliers (3,700 bits) between its power sums and its
rotators. It comes to 140,000 cells and 1.77 mm2 with buffers, against 521,000 cells and
5.62 mm2 before. The detector follows with 12,000 bits and the tracker with 9,000. In the large build no addressed array above 4,096 bits is left in flops. The addressed
arrays of 2,048 to 4,096 bits in flops are the prep's wait FIFO and the chest's output queue,
which are wide and shallow and would take more area in macros. The only larger tables in
logic are the front end's two 512 x 15 sine ROMs.

The QR step takes each complex product with q in three real multiplies, since the sum
and difference of the parts of q are registered with q, and forms each square from the
partial products on and above the diagonal. With Booth mapping a stage took 523,000 cells and
6.7 mm2, 1.5 mm2 of it in its 28 slot macros of 64 x 32 bits, against 684,000 cells and
9.4 mm2 before the three-multiply form. About half of those cells (255,000, 2.0 mm2) were
ABC's buffers.

Since then a column word and a row word share one format, which brings a stage's slot store
from 28 to 16 macros in the large build, and the pivot column is read back from the slot
store instead of travelling through the reciprocal square root as nine stages of side data.
The last step has no update datapath, ``|r|^2`` is formed from 24-bit partial products
instead of a 50-bit multiply, and the small build has 4-row columns and two steps. The rows
are bit-exact, and the prep latency grows by one cycle per step. Each step now also scales
its pivot into q half a column per cycle, on 8 multipliers instead of 16, which is as far as
that fold can go, because a one-stream pass needs a new q every 2 cycles. At the large-build
parameters the four steps then come to 446,112, 444,852, 431,371 and 242,982 cells with
buffers and the prep to 22.4 mm2 (``make synth SYN_TOPS=dvr_mimo_prep``, synthesis only).
The projection and update arrays were still unfolded then.

The steps now share one datapath on a fixed plan within the 2 x N_ss cycle frame (see the prep
design note): one reciprocal square root, one pivot scaler busy on every cycle and two lanes
of eight complex products, each busy on 6 of 8 cycles at the top rate in both modes. The
columns between steps and the finished steps live in two column banks and a row store of 64
words each. At the large-build parameters the prep with its row stage comes to 393,458 cells
(392,714 without buffers, 423,854 after rebuffering), 7.24 mm2 with 40 macros of 64 x 32,
33,881 flops and 88 multipliers of 32,057 partial-product bits, with 4.6 ns of setup slack at
the slow corner (``make synth SYN_TOPS=dvr_mimo_prep``). The QR datapath takes 266,681 cells
and 5.46 mm2 of that, the row stage 73,162 cells and 1.01 mm2, and the wait FIFO, now in flops,
24,820 cells and 0.40 mm2. The rows are bit-exact with those of the step stages.

Survivor store area
~~~~~~~~~~~~~~~~~~~

The register-exchange survivors of one decoder are 3,776 flops with a multiplexer each,
29,775 cells and 0.43 mm2 (0.38 mm2 without buffers). That is about 55 % of the decoder's
0.70 mm2 of logic without buffers. The four decoders of the large build take about 2.8 mm2
without buffers against about 31 mm2 for the rest of the receive path, where the four QR
step stages of ``dvr_mimo_prep`` took 4.8 mm2 each without buffers before they were folded,
1.5 mm2 of it in the slot macros. In cells, the four survivor stores are 119,000 and the four decoders
407,000 of the roughly 4.5 million of the large build, summed over its units. The survivors
therefore dominate each decoder but not the design. A banked
traceback would save at most the 1.5 mm2 of the four survivor stores, less its own RAM and
traceback logic. These figures are for the 64-step window that ``make synth`` last saw. The
96-step window keeps 91 bits per state, which is 5,824 flops per decoder.
