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
own slot store and keeps the best pivot candidate as the words go by. The pivot norm goes
through ``dvr_rsqrt``, which carries the pivot's place in the slot along. When the 1/sqrt
comes out, the stage reads the pivot column back and scales it to unit norm (``q``), and then
reads the other words back one per cycle. For each column it forms ``r = q^H a``, in basic
mode it subtracts ``r q`` and recomputes the norm, and it collects the ``r`` values for the
row. The finished step leaves as a row word behind the forwarded words, so the last stage
sends only row words (and, in beamformed mode, the picked columns, which are ignored). The
row stage (``dvr_mimo_prep_row``) computes the MSE, two reciprocals (``dvr_recip``) and the
scaled filter and cancellation terms, and writes the row.

Everything is sized from the unit's parameters. A column has ``NUM_CHAINS + NUM_STREAMS``
rows (8 in the large build, 4 in the small one), and there are ``NUM_STREAMS`` step stages.
A column word and a row word never need the same fields, so they share one packed union: the
column entries on one side, and the top of ``q``, the cancellation terms, the residual and
the pivot's 1/sqrt on the other. The last stage never updates a column, because no column
is left after the last step, so it has no update or norm datapath.

Every stage handles a subcarrier in at most 2 x N_ss cycles. Stages beyond ``nss_m1``
forward the words unchanged. The basic-mode read order copies the column swap of the
reference QR, so ties between equal norms are resolved the same way as in the model.

Schedule
--------

The table follows one four-stream subcarrier in basic mode, accepted in cycle 0. A cycle
is the one in which the named register holds the result.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Operation
   * - 0
     - Subcarrier accepted, noise variance into the sigma ``dvr_rsqrt``, matrix into the wait
       FIFO
   * - 9
     - 1/sqrt of the noise variance out, matrix leaves the FIFO
   * - 10
     - ``noise_var * m`` registered, serializer on column 0
   * - 11 to 14
     - Column words 0 to 3, sigma rounded into the diagonal row of their own column
   * - 12 to 15
     - Squares of the entries
   * - 13 to 16
     - Column words with their norms enter step 0 (``F_0`` = 16, the final word)
   * - F + 0
     - Pivot known as the final word goes by, its norm enters the step's ``dvr_rsqrt``
   * - F + 9
     - 1/sqrt of the pivot norm out, pivot column read from the slot store
   * - F + 10
     - Job starts, first half of the pivot column times the mantissa, second half parked
   * - F + 11
     - Second half times the mantissa, first half of ``q`` rounded
   * - F + 11 to F + 13
     - Reads of the three other words (columns or earlier rows), ``q`` ready from F + 13
   * - F + 14
     - Row word of the step (read slot with no memory access)
   * - read + 2
     - X0, read data registered
   * - read + 3
     - X1, products with ``q``, and ``q`` into the step's row word
   * - read + 4
     - X2, ``r`` summed and rounded
   * - read + 5
     - X3, ``r q`` and ``|r|^2``
   * - read + 6
     - X4, column updated, row word takes the ``r`` values
   * - read + 7, read + 8
     - X5 squares, X6 new norm, word leaves for the next step
   * - 38, 60, 82
     - ``F_1``, ``F_2``, ``F_3``, the row word of the previous step arriving
   * - 101 to 104
     - The four row words leave step 3 in QR order
   * - row + 1 to row + 3
     - R0 to R2, inverse norm squared, denominator, ``noise_var / r_ii^2``
   * - row + 10
     - Both reciprocals out
   * - row + 11 to row + 13
     - R4 to R6, gain and SNR, SINR, filter and cancellation products
   * - 115 to 118
     - The four rows written

A step reads M words of a subcarrier in M consecutive cycles from F + 11, the last of them
being its own row word, and sends the i-th one on at F + 19 + i, so the next step's final
word arrives at F + 18 + M. An active basic step reads M = N_ss words. An active beamformed
step reads every word, the pivot included, and adds its row word, so M = N_ss + k + 1 for
step k, except that the last step skips its pivot. A step beyond ``nss_m1`` forwards its
words and has no row word. Step 0 sees its final word at cycle 12 + N_ss. For one stream
the last row is written at cycle 103, for four basic streams at 118 and for four beamformed
streams at 127.

The step's one-job registers set the pace. A job, and the pivot read one cycle ahead of it,
must not start before the previous job has reached its row word, which holds inside a pass
because M is at most 2 x N_ss - 1 for an active step. A step beyond ``nss_m1`` reads one
word more than it forwards and so can take all 2 x N_ss cycles, but it has no use for ``q``
and reads no pivot.
When the stream count drops from one pass to the next, the shorter jobs of the new pass
catch up with the old pass in the later steps. A four-stream basic pass followed by a
one-stream pass needs the first subcarrier of the new pass to be accepted at least 17
cycles after the last one of the old pass, against the 8 that the input pacing gives. The
step checker asserts the rule.

Multipliers and stores
----------------------

Busy fractions are given for four streams at one subcarrier every 8 cycles, in basic mode
and, where different, in beamformed mode. The row stage and the input squares work on half
of the cycles.

A step scales its pivot into ``q`` half a column per cycle, taking the first half straight
from the slot read and the second half from a register one cycle later. The whole ``q`` is
written in one cycle, once the words of the previous job are past their products with
``q``. The scaling cannot be folded further than two cycles because
one-stream subcarriers arrive every 2 cycles and each needs its own ``q``. Its 8 multipliers
are therefore busy on every cycle with one stream, but on only 2 of 8 with four. In the
small build the scaling has 4 multipliers, busy on 2 of the 4 cycles of a two-stream
subcarrier. The projection and update arrays are not folded, so they work on a minority of
the cycles, because a basic step k updates only N_ss - 1 - k columns while every beamformed
step projects N_ss - 1.

.. list-table:: Large build
   :header-rows: 1
   :widths: 34 22 44

   * - Group
     - Real multipliers
     - Busy at the top rate
   * - Input, sigma product and ``dvr_rsqrt``
     - 1 and the rsqrt's own
     - 1 of 8 cycles
   * - Input, squares of the entries
     - 16 squarers
     - 4 of 8
   * - Each step, pivot ``dvr_rsqrt``
     - the rsqrt's own
     - 1 of 8
   * - Each step, pivot scaling into ``q``
     - 8
     - 2 of 8, every cycle with one stream
   * - Each step k, projection ``q^H a``
     - 24 (three per complex product)
     - 3 - k of 8 (basic), 3 of 8 (beamformed)
   * - Steps 0 to 2, update ``r q``
     - 24
     - 3 - k of 8 (basic), none (beamformed)
   * - Steps 0 to 2, squares of the updated entries
     - 16 squarers
     - 3 - k of 8 (basic), none (beamformed)
   * - Each step, ``|r|^2``
     - 2 squarers
     - none (basic), 3 of 8 (beamformed)
   * - Row stage, products and two reciprocals
     - 4, 8 for the filter, 8 for the cancellation terms
     - 4 of 8

.. list-table:: Stores
   :header-rows: 1
   :widths: 30 35 35

   * - Store
     - Large build
     - Small build
   * - Wait FIFO of the input stage
     - 8 matrices, registers
     - 8 matrices, registers
   * - Slot store of each step (``dvr_ram_2p``)
     - 64 words of 493 bits, 16 macros of 64 x 32
     - 32 words of 331 bits, 11 macros of 64 x 32
   * - Legacy flag queue
     - 4 bits
     - 4 bits

A slot holds the 2 x ``NUM_STREAMS`` words that a beamformed subcarrier can bring, and the 8
slots cover the one-stream case, where a subcarrier arrives every 2 cycles and stays about
13 cycles in a stage.

Flushes
-------

Prep has no flush input. A subcarrier that is inside prep when its tag is flushed goes on
through every stage, and its rows are written with its tag. The detector has dropped the tag
by then and never asks for those rows, and the next pass overwrites them. The chest stops
sending a flushed pass, so prep can see a pass end without its last subcarrier. The legacy
flag queue and the store's row count then still belong to the cut pass when the next pass
starts.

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
with 12 fraction bits and ``q`` is Q1.15. These widths leave headroom and have not been
narrowed by a quantization study against the implementation-loss budget. Sigma is
``noise_var * m >> (7 - e)`` from the ``dvr_rsqrt`` result ``(m, e)`` and rounded half up.
Every rounding in the unit is half up, and every narrowing saturates.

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
     - 103 to 127 cycles
     - 65 to 70 cycles

A stage that is not needed for the packet's stream count still passes the words through its
full pipeline, so the latency depends little on N_ss. The figures follow from the schedule
above. They are well above the 40 cycles of the architecture budget, and the budget row of
the microarchitecture carries them.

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
the input spacing, room in the wait FIFO, the row address range, and that a pass starts at
subcarrier 0 and runs in order within one tag, with its first row marked. The step checker
``dv/chk/dvr_mimo_prep_step_chk.sv`` asserts in every step that a job starts only after the
previous job has read its row word, that the write side never enters a slot that a job still
has to read, that the scaler holds one pivot at a time, and that every product with q and
every row word use the q of their own job.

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

The bench also runs passes back to back, with gaps and cut, each case as ``large_<case>`` and
``small_<case>``. Rows are matched to the passes in the order prep took them, and every row
checks ``wr_first``, ``wr_done``, the subcarrier order and, one cycle later, ``wr_tag``,
``wr_legacy`` and ``rows_written``. ``ready`` is checked against its rule on every cycle.
The cases are:

- ``pass_rise``: every pass follows the previous one at the accept limit, with no pilot beats,
  where the stream count stays or rises, including the legacy pass followed by the MIMO pass of
  its own tag, and basic followed by beamformed,
- ``pass_drop`` and ``pass_drop_pilots``: the stream count falls at the accept limit (four to
  one first), without and with the chest's four pilot beats in between,
- ``pass_mode``: a beamformed pass followed at the accept limit by a basic one of the same
  stream count,
- ``gaps``: every packet is sent twice, the second time with ``valid`` dropped for 1 to 20
  cycles before 30% of the subcarriers, and its rows must equal the first ones bit for bit,
- ``cut`` and ``cut_spaced``: every second packet has its legacy or MIMO pass cut after a
  random subcarrier and its tag flushed, and the next packet starts 0 to 40 (40 to 140) cycles
  later at subcarrier 0 with another stream count and is decoded by the detector,
- ``back_to_back``: passes of one stream count and mode at the accept limit, with the spacing
  staying exactly 2 x N_ss across the pass boundary.

The last packet of every group of passes that follow at once is decoded by the detector.
On the current design the ``pass_drop`` and ``pass_mode`` cases fail in both builds, and
``pass_drop_pilots`` fails in the large build, because a pass whose jobs are shorter than
those of the pass before catches up with it in the later steps.
