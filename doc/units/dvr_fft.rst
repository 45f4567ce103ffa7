dvr_fft
=======

``dvr_fft`` is one 64-point FFT pipeline. It takes one chain's window as a burst of 64 time
samples in natural order, one sample per cycle when the window buffer has one, and returns the
64 bins in bit-reversed order, scaled by the burst's block exponent. Two chains share one
pipeline, so the large build has two instances and the small build one.

The pipeline is a radix-2^3 single-path delay feedback (R2^3SDF) design. It has six radix-2
butterflies with delays of 32, 16, 8, 4, 2 and 1 samples. The first three butterflies form one
radix-8 half and the last three the other, with the only general twiddle multiplier placed
between the halves. Inside each half the twiddles are trivial: a -j after the first
butterfly and a power of W8 after the second, done with swaps, negation and a shift-add
multiply by 1/sqrt(2).

Stages
------

A butterfly with delay D stores the first D samples of every block of 2D in a flop FIFO of D
entries. During the second D samples it adds each stored sample to the new one, sends the sum
on and queues the difference. The differences leave on later cycles whether or not new input
arrives, so the last burst drains by itself and a new burst can follow without a gap. Every
stage keeps its own 6-bit count of valid samples, which gives the stream position p that
selects its twiddle. After the first butterfly, p[5] tells the sums (0) from the differences
(1).

.. list-table::
   :header-rows: 1
   :widths: 12 8 30 30 20

   * - Stage
     - Delay
     - Twiddle after the butterfly
     - Selected by
     - Output width
   * - ``butterfly1``, ``rotate1``
     - 32
     - -j
     - p[5] and p[4] both set
     - 14 integer
   * - ``butterfly2``, ``rotate2``
     - 16
     - W8^m, m = p[5] + 2 p[4]
     - p[3] set, else 1
     - 15 integer, 3 fraction
   * - ``butterfly3``, ``twiddle``
     - 8
     - W64^e, e = p[2:0] x bitrev(p[5:3])
     - table of 64 entries by p
     - 16 integer, 3 fraction
   * - ``butterfly4``, ``rotate4``
     - 4
     - -j
     - p[2] and p[1] both set
     - 17 integer, 3 fraction
   * - ``butterfly5``, ``rotate5``
     - 2
     - W8^m, m = p[2] + 2 p[1]
     - p[0] set, else 1
     - 18 integer, 3 fraction
   * - ``butterfly6``
     - 1
     - none
     -
     - 19 integer, 3 fraction

Output position p of the last butterfly holds natural bin bitrev(p), which is driven on
``index``. As an example, the fifth bin out of a burst (p = 4, binary 000100) is bin 8 (001000).

The W64 table is ``dvr_fft_twiddle_rom``, written by ``rtl/gen_fft_twiddle.py``. It holds
cos and -sin of 2 pi e / 64 in Q2.14 (16 bits, 1.0 = 16384) for every position, so no index
arithmetic sits in front of the multiplier.

Word growth and rounding
------------------------

The integer part grows by one bit per butterfly, from 14 bits after the first. The bound
behind it is the magnitude of a full-scale complex sample (2048 sqrt(2)) doubled by every
butterfly and kept by every rotation. After the sixth butterfly that is 185,363, inside 19
signed integer bits, so nothing can overflow before the output stage.

Three fraction bits are kept from the first W8 rotation on. There are three places that round,
and all of them round half up (add half an LSB, then shift right arithmetically):

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Place
     - Arithmetic
   * - W8 rotations
     - The odd powers multiply by 1 - 2^-2 - 2^-4 + 2^-6 + 2^-8 + 2^-14 + 2^-16 (1/sqrt(2)
       within 7.6e-7) with exact partial sums, then round to 3 fraction bits. Powers 0 and 2
       pass through at the same latency.
   * - Table twiddle
     - A 19 x 16 bit complex multiply with four real products. The sum of each pair is
       rounded from 14 + 3 to 3 fraction bits.
   * - Output stage
     - The 22-bit result is shifted right by exponent + 3 with rounding, and saturated.

Scaling rule
------------

Every bin is

   bin = saturate_16(round(X / 2^exponent))

where X[k] = sum over n of x[n] exp(-j 2 pi k n / 64) is the unnormalized DFT of the 12-bit
integer samples and ``exponent`` is the value that came with the burst. The supported range is
0 to 7. A larger value is treated as 7, and the checker flags it. Each component saturates to
-32768 or 32767 on its own. A bin with either component saturated has ``overflow`` set. The
exponent is chosen once per packet outside the FFT and is only applied here. The tag and the
exponent leave with every bin of the burst.

For example, a DC input of 2047 on both components gives X[0] = 131008 + j131008. With exponent
2 the bin is 32752 + j32752, and with exponent 1 both components saturate to 32767 and the
bin is flagged.

Flow control
------------

The pipeline takes a sample on every cycle that ``samples.valid`` is high and ``samples.ready``
is high. Valid may drop anywhere inside or between bursts, and the pipeline simply waits. Bursts
are framed by ``samples.last``, which must come with the 64th sample.

When the bin output is stalled (``spectrum.valid`` high and ``spectrum.ready`` low) the whole
pipeline holds, and ``samples.ready`` is low in that cycle. The ready path is therefore
combinational from ``spectrum.ready`` to ``samples.ready``. In the receiver the FD buffer keeps
ready high and treats a missing slot as an internal abort, so this hold is expected only in the
testbench. A stall adds its length to the latency of every burst in flight and loses no data.

Burst tags and exponents wait in a four-entry queue between the input and the output stage. At
most three bursts can be in the pipeline at once. A burst's entry is released when its last bin
enters the output stage, 82 cycles after its last sample, and the burst after next cannot start
earlier than 65 cycles after that sample.

Latency and throughput
----------------------

One sample per cycle is accepted with no gap between bursts, so a pipeline serves two chains
in 128 cycles per symbol. The last bin of a burst leaves 84 cycles after its last sample is
taken, when the output is not stalled. That is 63 cycles of delay lines and 21 pipeline
registers. The bins of back-to-back bursts leave with no gap either.

With two chains on one pipeline, the second chain's burst follows the first, so its last bin
leaves 64 + 84 = 148 cycles after the first burst's last sample. The window read comes on
top of that, and the sum must stay within 220 cycles from a window's last sample to its last
bin.

Overflow reporting
------------------

``overflow_count`` runs along with the bins and counts the saturated bins of the current burst
up to and including the bin on the interface. ``overflow_event`` is high in the cycle in which
the last bin of a burst with at least one saturated bin is handed over, so packet control can
count FFT overflows per burst with the tag on ``spectrum.tag`` in the same cycle.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 25 10 65

   * - Port
     - Direction
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - clock and synchronous active-low reset
   * - ``samples``
     - ``dvr_burst_if.dst``
     - 64-sample bursts with ``tag`` and ``exponent``, both constant over a burst
   * - ``spectrum``
     - ``dvr_bin_if.src``
     - bins in bit-reversed order with natural ``index``, ``last`` on the 64th, ``tag``,
       ``exponent`` and ``overflow``
   * - ``overflow_event``
     - out
     - last bin of a burst with a saturated bin is handed over
   * - ``overflow_count``
     - out, 7 bits
     - saturated bins of the burst so far, valid with ``spectrum.valid``

Verification
------------

The testbench in ``dv/tb/fft`` plays bursts written by ``gen.py`` and compares every bin with a
NumPy double-precision FFT of the same integer samples divided by 2^exponent. A component must
be within 4 LSB, or on the right rail when the exact value is more than 4 LSB beyond the
16-bit range. Within 4 LSB of a rail either outcome is accepted. The overflow flag must be set
on every bin that has to saturate and only on bins that sit on a rail. For every burst with no
bin near a rail, the rms error sqrt(mean over k of abs(bin[k] - X[k] / 2^exponent)^2) must be
at most 2 LSB. The tag, the exponent, the overflow event and, without stalls, a latency of at
most 100 cycles are checked too. The bound checker ``dvr_fft_chk`` asserts the burst and bin
framing, valid/ready stability on both sides, the exponent range, the ready rule above, the
overflow count and event, and the queue and butterfly invariants.

The results below were measured with ``python3 dv/run_tests.py fft``.

.. list-table::
   :header-rows: 1
   :widths: 14 40 12 12 12 10

   * - Case
     - Stimulus
     - RMS overall (LSB)
     - Worst burst RMS (LSB)
     - Largest error (LSB)
     - Latency (cycles)
   * - random
     - 48 random full-scale bursts, half at exponent 0
     - 0.463
     - 0.551
     - 1.27
     - 84
   * - tone
     - tones at 6 levels from 2047 to 1, integer and fractional frequencies
     - 0.281
     - 0.482
     - 0.93
     - 84
   * - ofdm
     - random QPSK on the 52 used subcarriers, -6 to -40 dBFS, two exponents each
     - 0.427
     - 0.480
     - 0.93
     - 84
   * - special
     - zero at every exponent, DC and Nyquist inputs
     - 0.000
     - 0.000
     - 0.00
     - 84
   * - saturate
     - DC, Nyquist, tones, corners and OFDM at low exponents, 32 bins saturated
     - 0.461
     - 0.536
     - 1.55
     - 84
   * - gaps
     - gaps of up to 120 cycles between bursts and random holes inside them
     - 0.430
     - 0.542
     - 1.01
     - 84
   * - nogap
     - 40 bursts back to back, no wait on input, no hole on output
     - 0.425
     - 0.479
     - 0.92
     - 84
   * - exponent
     - one burst at every exponent, up and down, back to back
     - 0.422
     - 0.567
     - 0.89
     - 84
   * - backpressure
     - the random case with the output ready low 30 % of the time
     - 0.463
     - 0.551
     - 1.27
     - 140
   * - dual
     - two pipelines side by side (``-GPIPES=2``), 64 bursts, back to back
     - 0.428
     - 0.495
     - 1.79
     - 84

Rounding the bins to integers alone gives 0.41 LSB rms, so the internal arithmetic adds
little. The error is largest at exponent 0, where the internal rounding counts
most.
