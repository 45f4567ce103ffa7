dvr_mimo_prep
=============

``dvr_mimo_prep`` turns the channel matrix of every data subcarrier into the coefficient rows
that the detector needs: the detection order, a filter row, the cancellation terms and the
post-detection SINR of each stream. It takes one subcarrier every 2 x N_ss cycles and writes
N_ss rows into the coefficient store (``dvr_coef_store``) for it. The rows have the same form in
both modes, so the detector does not know which mode produced them.

In basic mode we run a sorted modified Gram-Schmidt QR on the MMSE-augmented matrix
``A = [H; sigma I]``. At every step the remaining column with the smallest norm is taken as the
pivot, so the weakest stream lands in the last QR column and is detected first (V-BLAST order).
Row i of the filter is the conjugate of the channel part of ``q_i``, and it and the
cancellation weights ``R[i, l]`` are scaled by ``1 / (r_ii (1 - mse))`` with
``mse = sigma^2 / r_ii^2``, which removes the MMSE bias. The unbiasing factor ``1 - mse`` is
floored at 1/64. The SINR of the step is ``r_ii^2 / sigma^2 - 1``.

In beamformed mode the same hardware orders the streams by power, strongest first, and
projects the other columns on the pivot without updating them. This gives
``F = D^-2 M^H``, the cancellation terms ``G[s, j] / G[s, s]`` of ``G = M^H M`` for the streams
already detected, and the SINR ``G_ss / (sigma^2 + sum |G_sj|^2 / G_ss)`` over the streams
still to come. Both modes follow ``prep_basic`` and ``prep_beamformed`` of the reference model.

Structure
---------

The input stage takes a matrix, starts ``dvr_rsqrt`` on the noise variance to get sigma and
parks the matrix in a small FIFO until sigma is known. It then sends the N_ss columns, with
their norms, as one word per cycle into a chain of ``NUM_STREAMS`` step stages
(``dvr_mimo_prep_step``), one per QR step. A stage writes the words of a subcarrier into its
own slot memory (``dvr_ram_2p``, 8 slots of 8 words) and keeps the best pivot candidate as
the words go by. The pivot norm goes through ``dvr_rsqrt``, which carries the pivot column
along as side data, and the pivot is scaled to unit norm (``q``). The stage then reads the
other words back one per cycle. For each column it forms ``r = q^H a``, in basic mode it
subtracts ``r q`` and recomputes the norm, and it collects the ``r`` values for the row. The
finished step leaves as a row word behind the forwarded words, so the last stage sends only
row words (and, in beamformed mode, the picked columns, which are ignored). The row stage
(``dvr_mimo_prep_row``) computes the MSE, two reciprocals (``dvr_recip``) and the scaled
filter and cancellation terms, and writes the row.

Every stage handles a subcarrier in at most 2 x N_ss cycles. The multipliers of a stage work
on one column per cycle, so a stage has 8 complex multipliers for the projection, 8 for the
update and 8 squarers for the norm, whatever the stream count. Stages beyond ``nss_m1``
forward the words unchanged. The basic-mode read order copies the column swap of the
reference QR, so ties between equal norms are resolved the same way as in the model.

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
   * - ``chmat``
     - in
     - ``dvr_chmat_if.dst``: ``data[s][c]`` is the channel from stream ``s`` to chain ``c``,
       with subcarrier (data index 0 to 47), last, tag, ``nss_m1``, beamformed, legacy and
       noise variance
   * - ``coef``
     - out
     - ``dvr_coef_if.prep``: row writes to the coefficient store

``chmat.ready`` is low for 2 x N_ss - 1 cycles after a data subcarrier is taken and high
otherwise, so a source that keeps ``valid`` high gets exactly one subcarrier every 2 x N_ss
cycles. Transfers with ``pilot`` set are taken whenever ``ready`` is high and dropped.

Input formats
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Quantity
     - Format
   * - Channel ``h``
     - ``chan_t``, in the LSB of the FD bins (``y = h x`` for unit-power ``x``)
   * - Noise variance
     - Unsigned 24 bits (``NOISE_W``), ``sigma^2 = noise_var * 16`` bin LSB squared. Zero is
       taken as no noise, which makes the SINR saturate.

Inside, column entries are signed 24 bits with 6 fraction bits, norms are unsigned 50 bits
with 12 fraction bits and ``q`` is Q1.15. Sigma is ``noise_var * m >> (7 - e)`` from the
``dvr_rsqrt`` result ``(m, e)`` and rounded half up. Every rounding in the unit is half up,
and every narrowing saturates.

The rsqrt takes all 24 bits of the noise variance, and both of its products (sigma and the
MSE ``noise_var * 16 / r_ii^2``) are kept at 40 bits, so any variance up to 2^24 - 1 (sigma
up to 16,384 LSB) is used without clipping.

Row format
----------

A row of the store is ``coef_row_t`` of ``dvr_coef_if``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Meaning
   * - ``stream``
     - Stream detected at this step
   * - ``filter[c]``
     - 16-bit mantissa of the filter coefficient for chain ``c``, conjugate already applied
   * - ``shift``
     - Right shift that brings ``sum(filter[c] * y[c])`` to the soft-symbol format, so the
       filter value is ``filter * 2^-(shift + 12)`` per bin LSB
   * - ``cancel[s]``
     - Weight of the decision of stream ``s``, signed Q5.10 (range +-32). Zero for the
       streams not yet detected and for the stream of the row itself
   * - ``sinr``
     - Linear SINR, unsigned Q12.4, saturated at 4095.9375 (36.1 dB)

The filter mantissa is ``round(conj(q) * g / 2^16)``, where ``g`` is the 16-bit gain mantissa
in [1, 2) with the exponent ``E``. The shift is ``2 - E`` clamped to 0 to 63, and whatever the
clamp removes is put back into the mantissa (with saturation). The gain is
``inv_sqrt(r_ii^2) / (1 - mse)`` in basic mode and ``inv_sqrt(G_ss)`` in beamformed mode.

The row of subcarrier ``k`` and detection step ``i`` is written to address
``k * N_ss + i``. The rows of a subcarrier are written on N_ss consecutive cycles in QR
order, which in basic mode is the reverse of the detection order. ``wr_done`` marks the last
row of the last subcarrier of a pass, and ``wr_first`` the first row of subcarrier 0.
``wr_tag`` takes the tag of a row one cycle after the row is written, in the same cycle as the
store's row count, so the detector never sees the new tag with the old count.

A tag gets two passes. The chest first sends the legacy estimate as a one-stream channel for
the header, with ``legacy`` high on every beat, and after the header result the MIMO estimate
with ``legacy`` low. The flag travels down the QR pipeline with the tag, and ``wr_legacy`` takes
it with the same timing as ``wr_tag``. The detector needs the flag because the row count alone
does not show which pass is in the store.

Prep has no flush input. When the current tag is flushed, the chest drops the rest of its pass,
so prep may see a pass end without ``last``. The rows already inside still go out with the
flushed tag, which the detector ignores. Nothing else is left behind, because a pass is
recognised by its subcarrier 0 and not by the ``last`` of the pass before it.

Coefficient store
-----------------

``dvr_coef_store`` holds 48 x ``NUM_STREAMS`` rows in a ``dvr_ram_2p`` with ``OUT_REG`` set,
so ``rd_row`` and ``rd_data_valid`` come 2 cycles after ``rd_valid``. ``rows_written`` counts
the rows written since the last row with ``wr_first``, that is within the current pass. A read and a
write of one address in the same cycle return the old row. Prep must not start a pass while
the detector still reads the previous one, because both share the store.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Figure
     - Large build (4 streams)
     - Small build (2 streams)
   * - Subcarrier spacing at the input
     - 2 x N_ss cycles
     - 2 x N_ss cycles
   * - Accept to last row written (measured)
     - 99 to 123 cycles
     - 63 to 68 cycles

A stage that is not needed for the packet's stream count still passes the words through its
full pipeline, so the latency depends little on N_ss. It is well above the 40 cycles of the
architecture budget, which moves the end of prep in the worst-case packet from 490 to about
573 cycles after the last sample.

Verification
------------

The bench ``dv/tb/mimo`` drives prep, the store, the FD buffer and ``dvr_mimo_det`` together.
``gen.py``
draws the channels, quantizes them to ``chan_t`` and the noise variance to its format, and
runs ``prep_basic`` or ``prep_beamformed`` on exactly these values. Each case has 16 packets
with 1 to ``NUM_STREAMS`` streams in both modes, with well-conditioned (condition number below
4) and random channels, and in basic mode also near-singular ones. The SNR of a packet is
drawn from 18 to 30 dB. The cases ``large_lowsnr`` and ``small_lowsnr`` draw it from 4 to 6 dB
instead, which puts every noise variance above 65,535 (110,000 to 240,000 with the seeds in
``runs``), and ``gen.py`` stops if one is not. In the near-singular packets, subcarriers 12
to 21 have two nearly parallel columns (or, with one stream, a channel 40 dB weaker). Four
pilot transfers open every pass and must leave no row. The cases with a header
(``+header``, which the flush and contention cases also set) first send a legacy pass of a
random one-stream channel and check its rows the same way.

.. list-table:: Row checks
   :header-rows: 1
   :widths: 30 70

   * - Check
     - Rule
   * - Order
     - ``stream`` equals the model's order, except on subcarriers where a 0.2% perturbation
       of the channel changes the model's own order
   * - SINR
     - Within 0.5 dB of the model (saturated to the row format) on well-conditioned
       subcarriers where the model SINR is at least 1
   * - Filter
     - ``|F - F_model| / |F_model|`` at most 0.01 on well-conditioned subcarriers
   * - Cancellation
     - ``|dRe| + |dIm|`` at most 0.01 per term, for model terms inside the +-32 range
   * - Near-singular band
     - A step whose model SINR is below 1 must report at most 4
   * - Rate
     - Every accept follows the previous one by exactly 2 x N_ss cycles

The filter and cancellation limits leave room for the growth of the Q.6 and Q1.15 rounding
(about 2^-14 relative) with the condition number. The bench also checks ``wr_tag`` and
``wr_legacy`` one cycle after every row. The checker ``dv/chk/dvr_mimo_prep_chk.sv`` asserts
the input spacing, room in the wait FIFO, the row address range, and that every row belongs to
a queued pass that had room.

.. list-table:: Measured, seeds 1 to 4
   :header-rows: 1
   :widths: 40 30 30

   * - Result
     - Large build
     - Small build
   * - Largest SINR error
     - 0.008 dB
     - 0.017 dB
   * - Largest relative filter error
     - 1.1e-4
     - 1.0e-4
   * - Largest cancellation error
     - 9.9e-4
     - 9.5e-4
   * - Largest SINR error, low-SNR cases (seeds 5 and 6)
     - 0.109 dB
     - 0.115 dB

The larger SINR error of the low-SNR cases comes from the row format. Many SINRs there are
close to 1, where the 1/16 step of ``sinr`` is worth up to 0.13 dB. Their largest filter
errors are 1.3e-4 (large) and 1.1e-4 (small), and their largest cancellation errors 9.6e-4
and 9.5e-4.
