dvr_demap
=========

``dvr_demap`` turns the detector's soft symbols into 5-bit LLRs. It takes one data subcarrier
of one stream per cycle, with the post-detection SINR of that subcarrier, and returns
N_BPSC LLRs for it in the same order. There is one instance, shared by all streams, because
the detector already interleaves the streams row by row.

We use the usual piecewise-linear (max-log) bit metrics of a Gray-mapped square
constellation. The soft symbol is first brought to constellation units, where the points sit
at +-1, +-3, +-5 and +-7. Each bit metric is then weighted by the SINR and a gain that
depends only on the modulation, rounded and saturated.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``pkt``
     - in
     - ``dvr_pkt_if.unit``: ``flush_valid`` with ``flush_tag`` only
   * - ``soft_in``
     - in
     - ``dvr_soft_if.dst``: soft symbol (``soft_t``, 1.0 = 2^12 at the unit-power
       constellation scale), linear SINR (unsigned, 4 fractional bits), modulation, stream,
       subcarrier, last and tag
   * - ``llr_out``
     - out
     - ``dvr_llr_if.src``: six 5-bit LLRs (element 0 is the first bit), with the modulation,
       stream, last and tag of the input

The subcarrier index is not passed on. Modulation, stream, last and tag leave with the LLRs
of the same subcarrier unchanged.

Integer formula
---------------

All arithmetic is on integers. ``x`` is ``data.re`` or ``data.im`` (signed 16 bits), ``s`` is
``sinr`` (unsigned 16 bits) and ``>>`` is an arithmetic shift right, which rounds towards
minus infinity. For each subcarrier:

1. Constellation units with 8 fractional bits, for I and Q:
   ``y = (x * R + 2^15) >> 16``.
2. SINR weight with 6 fractional bits, clamped to 18 bits:
   ``w = min((s * G + 2^9) >> 10, 2^18 - 1)``.
3. Bit metrics ``m`` in the units of ``y`` (so 2.0 is 512 and 4.0 is 1024), from the I value
   ``yi`` and the Q value ``yq``:

   * BPSK: ``yi``. The Q value is ignored.
   * QPSK: ``yi``, ``yq``.
   * 16-QAM: ``yi``, ``512 - |yi|``, ``yq``, ``512 - |yq|``.
   * 64-QAM: ``yi``, ``1024 - |yi|``, ``512 - ||yi| - 1024|``, ``yq``, ``1024 - |yq|``,
     ``512 - ||yq| - 1024|``.

4. LLR for each metric, in the order listed:
   ``llr = max(-15, min(15, (m * w + 2^13) >> 14))``.

The unused elements of ``llr_out.data`` (element 1 and up for BPSK, 2 and up for QPSK, 4 and
5 for 16-QAM) are 0. The constants depend on the modulation:

.. list-table::
   :header-rows: 1
   :widths: 20 20 20 40

   * - Modulation
     - ``R``
     - ``G``
     - Meaning
   * - BPSK
     - 4096
     - 16384
     - 1 and 4, with 12 fractional bits
   * - QPSK
     - 5793
     - 8192
     - sqrt(2) and 2
   * - 16-QAM
     - 12953
     - 1638
     - sqrt(10) and 0.4
   * - 64-QAM
     - 26545
     - 390
     - sqrt(42) and 4/42

An example: a 16-QAM subcarrier with ``x = (1295, -3886)``, close to the point (1, -3), and an
SINR of 10 dB (``s = 160``). Then ``yi = 256`` and ``yq = -768``, ``w = 256``, the metrics are
256, 256, -768 and -256, and the LLRs are 4, 4, -12 and -4. At 20 dB (``s = 1600``) the
weight is 2559 and all four LLRs saturate.

No step can overflow. ``|y|`` stays below 13,300, the metrics fit in 16 bits, and the clamp
on ``w`` only acts where every nonzero metric already saturates, so it never changes a
result.

Choice of scale
---------------

With unit-power symbols and noise variance 1/SINR, the max-log LLR of a bit is
4 x SINR / N x m, where N is the constellation's energy normalization (1, 2, 10 or 42) and m
is the metric in constellation units. The gain ``G`` is exactly 4 / N, so one LSB of the
output is one unit of the max-log LLR for every modulation, and the decoder sees the same
scale whatever the MCS. Apart from the rounding of ``y`` and ``w``, the LLR is the model's
floating-point demapper output rounded and saturated.

We picked this scale by running the model's transmitter and decoder over a channel with
independent Rayleigh fading on every subcarrier and one receive antenna, 60 packets of 200
bytes per point, with the LLRs from this formula at 1/4, 1/2, 1, 2 and 4 times the gain above
and from the floating-point demapper. At MCS 0, 2, 4, 5, 6 and 7 (3, 6, 12, 15, 19 and 21 dB)
the chosen gain gave 2, 6, 3, 40, 17 and 13 packet errors against 2, 8, 3, 41, 12 and 14 in
floating point. Twice the gain gave 3, 9, 3, 43, 14 and 16, half the gain 3, 11, 8, 49, 24
and 24, and four times the gain 6, 13, 9, 50, 20 and 25. With 60 packets a point these counts
are rough, but the chosen gain is never clearly worse than floating point. Strong bits
saturate often at this scale, which costs little, while a coarser scale leaves the weak bits
of a faded subcarrier with too few levels.

Pipeline
--------

The unit takes a subcarrier on every cycle in which ``soft_in.ready`` is high and returns it
4 cycles later. The stages are:

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Stage
     - Work
   * - 1
     - ``x * R`` for I and Q and ``s * G``, with rounding
   * - 2
     - Metrics and the weight clamp
   * - 3
     - Six ``m * w`` products (16 x 19 bits) with rounding
   * - 4
     - Saturation into the output register

Each stage has its own valid bit and loads when it is empty or when the stage after it moves,
so bubbles are squeezed out while ``llr_out.ready`` is low. ``soft_in.ready`` is high whenever
stage 1 is empty or moving. With ``llr_out.ready`` held high the throughput is one subcarrier
per cycle and at most four subcarriers are inside the unit.

``soft_in.ready`` is combinational from ``llr_out.ready`` and our valid bits alone, and it
drives the detector's FIFO pop in the same cycle. The flush therefore only acts on the valid
bits at the edge, and the deinterleaver keeps it out of ``llr_out.ready`` as well. The case
``ready_cone`` of the ``deint`` bench checks both cones in the netlist.

Flushes
-------

A flush drops the flushed tag's subcarriers wherever they are in the unit. In the flush cycle
each of the four stages compares its tag with ``flush_tag`` and loses its valid bit on a match,
and a subcarrier of the tag offered on ``soft_in`` in that cycle is taken and dropped. The one
exception is the output register. If it holds a subcarrier of the tag and ``llr_out.ready`` is
high in the flush cycle, that subcarrier leaves, and the deinterleaver drops it there. Otherwise
``llr_out.valid`` falls at the next edge without a transfer, which is the only case in which it
does. This happens, for example, when the deinterleaver's fill buffer is full in the flush
cycle. Nothing of the tag leaves after the flush cycle until a new subcarrier of the tag enters,
however long the output is held. Subcarriers of other tags keep their order.

For example, four header subcarriers of tag 2 are inside while the output is held for 30
cycles, and tag 2 is flushed in the third of those cycles. All four are dropped, and the first
subcarrier to leave after the hold is the next one the detector sent.

Special cases
-------------

A modulation code other than the four listed is demapped as BPSK. The checker flags it as an
upstream error. Reset clears the stage valid bits and drops any subcarriers in flight, and
``soft_in.ready`` is low while ``rst_n`` is low.

Verification
------------

The testbench (``dv/tb/demap``) drives about 9,400 subcarriers of every modulation in random
order: every constellation point, the decision boundaries exactly and one LSB to either side,
full-scale and mixed-sign inputs, noisy points with SINR from -3 to 36 dB, and uniformly
random inputs. SINR values include 0 and 65,535. ``gen.py`` computes the expected LLRs from
the formula above with Python integers, and the bench compares every element, the modulation,
stream, last and tag bit-exact. ``gen.py`` also stops if any expected LLR is further than
1 + w / 256 (w as a real number) from the reference model's floating-point LLR after
saturation, which ties the formula to the model.

The case ``stalls`` drops input valid and output ready on 30% of cycles, ``stream`` runs with
neither and requires one subcarrier per cycle, and ``reset`` pulls ``rst_n`` low in
mid-traffic. The subcarriers inside the unit at that moment are lost, ``llr_out.valid`` must
be low from the first reset edge on, and the next subcarrier is offered in the first cycle
after reset. The case ``flush`` flushes every other tag halfway through its 192 rows. The
output is held while up to six more rows of the tag are offered, the flush comes with the
input idle, and the output stays held for 9 to 40 cycles after it, so the flushed subcarriers
are still inside long after the flush. Every other flush lets the output go in the flush
cycle. The rest of the tag's rows are not sent, and the bench fails on any subcarrier of the
tag that leaves after its flush cycle, while every other subcarrier must match.
``dvr_demap_chk`` checks the
output handshake, which a flush of the waiting entry's tag may end, the LLR range, the zero
elements, a legal input modulation, that at most four subcarriers are in flight, and that
every output is a subcarrier of a tag still inside.
