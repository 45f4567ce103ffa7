dvr_mimo_det
============

``dvr_mimo_det`` equalizes the data subcarriers with the rows that ``dvr_mimo_prep`` left in
the coefficient store and hands one soft symbol per stream and subcarrier to the demapper.
It works on one stream row per cycle, so a symbol takes 48 x N_ss cycles (192 with four
streams), and the same datapath serves both detection modes.

For every subcarrier we read its N_ss rows in detection order. Each row gives
``z = F y`` on ``NUM_CHAINS`` complex multipliers (``dvr_cmult``), shifted back by the row's
shift. A CORDIC of our own removes the common phase and SCO ramp of the symbol. The decisions
of the streams already detected on this subcarrier are then subtracted with the row's
cancellation terms, the result is the soft symbol, and it is sliced to the constellation so
that the next row can use it. Soft symbols leave through a 48-entry FIFO with valid/ready.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``y_valid``, ``y_ready``
     - in, out
     - Handshake of one received vector
   * - ``y_data``
     - in
     - ``bin_t`` per chain, the FD bins of the subcarrier
   * - ``y_subcarrier``
     - in
     - Data subcarrier index 0 to 47
   * - ``y_last``
     - in
     - Last subcarrier of the symbol
   * - ``y_tag``
     - in
     - Packet tag
   * - ``nss_m1``, ``modulation``
     - in
     - Stream count minus one and modulation, sampled with every vector
   * - ``phase``, ``ramp``
     - in
     - Common phase and SCO ramp of the symbol, sampled with every vector
   * - ``coef``
     - in
     - ``dvr_coef_if.det``: row reads, ``rows_written`` and ``wr_tag``
   * - ``soft_out``
     - out
     - ``dvr_soft_if.src``: soft symbol, SINR, stream, subcarrier, modulation, last, tag
   * - ``sinr_mean_valid``, ``sinr_mean``, ``sinr_mean_tag``
     - out
     - Mean SINR per stream, one pulse per symbol

A vector is taken when all of these hold: ``wr_tag`` equals ``y_tag``, ``rows_written`` is at
least (k + 1) x N_ss for subcarrier k, the FIFO has room for N_ss more rows beyond those in
flight, and the previous subcarrier is in its last read cycle. With rows and room available a
vector is taken every N_ss cycles.

Phase and ramp
--------------

Angles have ``PHASE_W = 16`` bits with 2^16 for a full turn. For data subcarrier k the
detector forms ``angle = phase + ramp * f(k)`` modulo 2^16, where ``ramp`` is signed and
``f(k)`` is the signed frequency index of the subcarrier (-26 to 26 without 0 and the pilots
at -21, -7, 7 and 21, so ``f(0) = -26`` and ``f(47) = 26``). The received vector is taken to
be turned by ``+angle``, and ``z`` is turned by ``-angle``. For example, ``phase = 0x4000``
and ``ramp = 0`` undo a common rotation of 90 degrees.

Arithmetic
----------

All steps are on integers, every rounding is half up and every narrowing saturates.

1. ``acc = sum(filter[c] * y[c])`` at full precision (33 bits per product).
2. ``z = (acc + 2^(shift-1)) >> shift``, saturated to 22 bits with 12 fraction bits. The
   range of ±512 covers the large values that weak streams reach before cancellation.
3. ``z`` is turned by ``-angle`` in ``dvr_cordic`` (22-bit data, 18 iterations), which is
   within 1 LSB.
4. The cancellation terms are brought to constellation units at fraction 14,
   ``c' = (cancel * S + 2^10) >> 11``, with the scale ``S`` of the modulation in Q1.15
   (32767, 23170, 10362 and 5056 for BPSK, QPSK, 16-QAM and 64-QAM).
5. With the decisions ``a`` of the earlier streams on the odd-integer grid,
   ``soft = z_rot - ((sum(c' * a) + 2) >> 2)``, saturated to ``soft_t`` (Q3.12).
6. The slicer compares each part of the unsaturated value with 2, 4 and 6 times the scale
   (4096, 2896, 1295 and 632 per unit), clips to the constellation and returns ±1, ±3, ±5
   or ±7. A value exactly on a threshold goes up, which matches ``floor`` in the model.
   BPSK keeps only the real decision.

Decisions of the other streams are cleared when a subcarrier starts, and the cancellation
terms of streams not yet detected are zero anyway. The ``sinr`` of a soft symbol is the row's
SINR unchanged (Q12.4, linear). ``last`` is set on the final stream row of the subcarrier that
came with ``y_last``.

Step 5 closes the loop from one row's decision to the next row in a single cycle. It holds up
to four 22 by 4-bit products, a five-input sum, the subtraction and the slicer compares.

Mean SINR
---------

The record wants the mean of the linear SINR over the 48 subcarriers for every stream. The
detector adds the row SINRs of each stream over a symbol and, on the symbol's last row,
outputs ``(sum * 5461 + 2^17) >> 18`` per stream (5461 is 2^18 / 48 rounded) with
``sinr_mean_valid`` high for one cycle. Every symbol of a packet gives the same value, because
the rows do not change within a packet.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Figure
     - Value
   * - Rate, ready held high
     - One stream row per cycle, 48 x N_ss cycles per symbol (measured)
   * - Vector taken to its first soft symbol
     - 34 cycles (measured), of which 22 are ``dvr_cordic`` and 4 ``dvr_cmult``

This is 10 cycles above the detector budget of 24, almost all of it in the CORDIC.

Verification
------------

The bench ``dv/tb/mimo`` is described with ``dvr_mimo_prep``. ``gen.py`` passes two data
symbols per packet with random points of one modulation (BPSK to 64-QAM, changing per
packet) through the quantized channel, adds noise at 18 to 30 dB, turns every subcarrier by
a random phase and ramp, quantizes the bins to 16 bits, and runs ``detect`` of the model on
the same bins turned back. The model's soft values are clipped to the ``soft_t`` range before
the comparison.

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
   * - Order, SINR, index, tag, last
     - Stream as in the model, SINR equal to the row, subcarrier, tag and ``last`` exact
   * - Mean SINR
     - Exactly the rounded mean of the rows, and within 0.5 dB of the model on packets whose
       rows are all well-conditioned
   * - Rate
     - With ready held high, the second symbol takes exactly 48 x N_ss cycles

The 0.01 limit comes from the formats. A cancellation term in Q5.10 is off by at most 2^-11 in
each part, and a 64-QAM corner point has a magnitude of 1.53, so each of up to three cancelled
streams adds at most 1.5e-3 to ``|dRe| + |dIm|``. The rounding of ``z``, the CORDIC and the
rounding of the sum add about 1e-3, and the filter error of 1e-4 relative adds up to 8e-4 on
a large ``z``, which gives 6.3e-3 in all. A symbol is not compared when an earlier decision
of the model on that subcarrier lies within 0.1 constellation units of a threshold, because
the hardware may then decide the other way, nor when the row has a cancellation term outside
±32. The cases with ``+stall`` drop ``soft_out.ready`` at random in 30% or 40% of the cycles.
The checker ``dv/chk/dvr_mimo_det_chk.sv`` asserts the output handshake, that only written
rows are read and that the FIFO space was reserved.

.. list-table:: Measured, seeds 1 to 4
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
   * - Symbols compared outside the band, and skipped
     - 7,119 and 263
     - 4,462 and 45

The FD-buffer read port (``dvr_fdrd_if``) is not used yet. The vector comes in on the plain
``y_*`` ports, so a small reader that turns subcarrier indices into bin requests is still
needed in front of the detector.
