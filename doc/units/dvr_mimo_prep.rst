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

The input stage takes a matrix, starts a ``dvr_rsqrt`` on the noise variance to get sigma
and parks the matrix in a small FIFO until sigma is known. It then sends the N_ss columns,
with sigma in their diagonal rows and with their norms, as one word per cycle to the QR
datapath (``dvr_mimo_prep_qr``). That datapath runs the N_ss steps of every subcarrier on
shared hardware: one ``dvr_rsqrt`` for the pivot norms, one pivot scaler
(``dvr_mimo_prep_scale``), the complex product lanes (``dvr_mimo_prep_lane``), one update path, the column store and the row
store. The row stage (``dvr_mimo_prep_row``) computes the MSE, two reciprocals
(``dvr_recip``) and the scaled filter and cancellation terms, and writes the row.

The QR datapath is built from four stage modules, joined by the buses of
``dvr_mimo_prep_qr_if``. That interface also holds the sizes and the tag and pivot word
formats that the stages share. ``dvr_mimo_prep_qr`` itself only keeps the stream count and
mode of the subcarriers inside, and gives every subcarrier its place in the stores and a
3-bit sequence label that the checker follows through the stages.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Module (instance)
     - Contents
   * - ``dvr_mimo_prep_qr_step`` (``u_step``)
     - Step lists, step starts and the choice of the pivot, the shared ``dvr_rsqrt``, the age
       of every step, and the pivot and projection reads timed by those ages
   * - ``dvr_mimo_prep_qr_store`` (``u_store``)
     - Column banks, the choice between input and updated columns for each write, and the
       read data registered with their tags
   * - ``dvr_mimo_prep_qr_lanes`` (``u_lanes``)
     - Pivot scaler and the ``q`` of every step, product lanes and adder trees, the update
       path and the new norms
   * - ``dvr_mimo_prep_qr_rows`` (``u_rows``)
     - Row words, row store and the row reads in QR order

A step works as follows. Its list holds the remaining columns of the subcarrier, each with
its column number and norm. When the step starts, the pivot is picked from the list (the
first smallest norm in basic mode, the streams ranked by power in beamformed mode) and its
norm enters the shared ``dvr_rsqrt``, which carries the job along. Two cycles before the
1/sqrt comes out, the pivot column is read from the column store. The scaler multiplies it
into ``q`` half a column per cycle, and ``q`` of the step is written two cycles after the
1/sqrt. The other columns are then read one by one. Two cycles after a read a lane forms
``conj(q) a`` row by row, the adder tree gives ``r = q^H a`` in the next cycle, and in basic
mode the update lane forms ``r q`` right after it. The column is read once for both, because its entries
travel with it to the subtraction. The updated column goes back to the store for the next
step, and its new norm lands in the next step's list. The ``r`` values collect in the row
word of the step, which also takes ``q``, the pivot norm and the 1/sqrt. The row word is
written to the row store at the end of the step's frame. When the last step of a
subcarrier has written its row, the N_ss rows are read on consecutive cycles in QR order
and sent to the row stage.

Everything is sized from the unit's parameters. A column has ``NUM_CHAINS + NUM_STREAMS``
rows (8 in the large build, 4 in the small one). The large build has two lanes and two
column banks, the small build one of each. The basic-mode read order copies the column
swap of the reference QR, so ties between equal norms are resolved the same way as in the
model. In beamformed mode the columns are never updated, so the ranking by power is made
once, when step 0 starts, with the first of equal norms ahead.

Schedule
--------

A subcarrier is accepted only at the start of a frame of 2 x N_ss cycles. Every step and
operation then has a fixed cycle after the accept, and so a fixed phase in the frame. The
plan ``dvr_mimo_prep_plan_pkg`` is generated by ``rtl/gen_prep_plan.py``, which searches,
for every stream count and mode, the step gap, the read offsets and the bank of every step
such that no two operations of the subcarriers in flight meet on the 1/sqrt, the scaler, a
bank's read or write port, a lane, the update path or the row store. It also checks that
a basic step starts only when its list is complete and before the next subcarrier's
columns overwrite it. Two streams or fewer are planned for one lane, so the small build
uses the same plan.

The table follows one four-stream subcarrier in basic mode, accepted in cycle 0. A cycle
is the one in which the named operation takes place, and the phase is the cycle modulo 8.

.. list-table::
   :header-rows: 1
   :widths: 22 14 64

   * - Cycle
     - Phase
     - Operation
   * - 0
     - 0
     - Subcarrier accepted, noise variance into the sigma ``dvr_rsqrt``, matrix into the
       wait FIFO
   * - 9 to 12
     - 1 to 4
     - Sigma known, column words serialized, squares of the entries
   * - 13 to 16
     - 5 to 0
     - Column words with their norms written to bank 0 and to the list of step 0
   * - 17, 39, 61, 83
     - 1, 7, 5, 3
     - Steps 0 to 3 start: pivot picked, its norm into the shared ``dvr_rsqrt``
   * - 24, 46, 68, 90
     - 0, 6, 4, 2
     - Pivot read (banks 0, 0, 1, 1)
   * - 26, 48, 70, 92
     - 2, 0, 6, 4
     - 1/sqrt out, first half of the pivot scaled (second half one cycle later)
   * - 28, 50, 72, 94
     - 4, 2, 0, 6
     - ``q`` of the step written
   * - 27 to 29, 49 and 50, 71
     - 3 to 5, 1 and 2, 7
     - Column reads of steps 0, 1 and 2 for their projections
   * - read + 2
     -
     - Projection products on lane 0
   * - read + 4
     -
     - ``r`` known and into the row word, update products on lane 1
   * - read + 6
     -
     - Updated column written to the bank of the next step (0, 1 and 1)
   * - read + 8
     -
     - New norm in the next step's list
   * - 37, 59, 81, 103
     - 5, 3, 1, 7
     - Row words of steps 0 to 3 written to the row store
   * - 104 to 107
     - 0 to 3
     - The four rows read in QR order
   * - 108 to 111
     - 4 to 7
     - The four rows enter the row stage
   * - 120 to 123
     - 0 to 3
     - The four rows written

The plans of the other stream counts and of beamformed mode have the same form. In
beamformed mode a step does not depend on the updates of the one before it, so a step starts
10 cycles after the one before (the 1/sqrt latency and one cycle), and every step reads the
N_ss - 1 other columns. The four steps of a four-stream subcarrier use the scaler in phases
(2, 3), (4, 5), (6, 7) and (0, 1) of every frame, and the 1/sqrt in phases 1, 3, 5 and 7.

.. list-table:: Plans, cycles after the accept
   :header-rows: 1
   :widths: 16 12 14 18 18 22

   * - Streams
     - Mode
     - Step gap
     - Read offsets
     - Banks of the steps
     - Last row written
   * - 1
     - both
     - none
     - none
     - 0
     - 45
   * - 2
     - basic
     - 22
     - 0
     - 0, 0
     - 71
   * - 2
     - beamformed
     - 10
     - 0
     - 0, 0
     - 59
   * - 3
     - basic
     - 20
     - 0, 1
     - 0, 1, 1
     - 93
   * - 3
     - beamformed
     - 10
     - 0, 1
     - 0, 0, 0 (pivots from bank 1)
     - 73
   * - 4
     - basic
     - 22
     - 0, 1, 2
     - 0, 0, 1, 1
     - 123
   * - 4
     - beamformed
     - 10
     - 0, 1, 4
     - 0, 0, 1, 1
     - 87

The step gap counts from a step's start to the next step's start, and a read offset is
counted from the cycle after the step's 1/sqrt. A step's job registers are replaced when the
same step of the next subcarrier gets its 1/sqrt, one frame later, and its ``q`` two cycles
after that, so all reads of a step fall within 2 x N_ss - 2 cycles of its 1/sqrt.

Stream-count and mode changes
-----------------------------

The plans of two configurations do not interleave. When the subcarrier at the input has
another stream count or mode than the subcarriers inside prep, ``chmat.ready`` stays low
until the last of them has left the column and row stores (its last row read). The first
subcarrier of the new configuration is then taken at once and starts a new frame. The
passes of one packet (legacy, then MIMO) and of consecutive packets are far more than one
prep latency apart, so the rule costs nothing in practice. At worst it delays the first
subcarrier of a pass by 107 cycles, the time from the accept of a four-stream basic
subcarrier to its last row read. The top-level checker asserts that a subcarrier is taken
only on a frame start or into an empty prep, and that a new configuration is taken only into
an empty prep.

Multipliers and stores
----------------------

Busy fractions are given for four streams at one subcarrier every 8 cycles, in basic and
in beamformed mode. With fewer streams a plan uses a smaller share of the lanes.

.. list-table:: Large build
   :header-rows: 1
   :widths: 30 26 22 22

   * - Group
     - Real multipliers (operand bits)
     - Busy, basic
     - Busy, beamformed
   * - Input, sigma product and ``dvr_rsqrt``
     - 1 (24 x 16) and the rsqrt's own
     - 1 of 8
     - 1 of 8
   * - Input, squares of the entries
     - 16 squarers (24)
     - 4 of 8
     - 4 of 8
   * - Pivot ``dvr_rsqrt``, shared by the steps
     - the rsqrt's own
     - 4 of 8
     - 4 of 8
   * - Pivot scaling into ``q``
     - 8 (24 x 17)
     - 8 of 8
     - 8 of 8
   * - Lane 0, projections
     - 24 (16 x 25, 24 x 17)
     - 6 of 8
     - 6 of 8
   * - Lane 1, updates or projections
     - 24 (16 x 25, 24 x 17)
     - 6 of 8
     - 6 of 8
   * - Update path, squares of the updated entries
     - 16 squarers (24)
     - 6 of 8
     - none
   * - ``|r|^2`` for the residual
     - 2 squarers (24) per lane
     - none
     - 6 of 8 per lane
   * - Row stage, products and two reciprocals
     - 4, 8 for the filter, 8 for the cancellation terms
     - 4 of 8
     - 4 of 8

A complex product with ``q`` takes three real multiplies, because the sum and difference of
the parts of ``q`` are stored with ``q``. A projection and an update use the same three
multiplies and swap only the sum and the difference. In the small build the lane has 4 rows
(12 multipliers) and does both the projection and the update of a two-stream basic
subcarrier, busy on 2 of 4 cycles in either mode, and the scaler has 4 multipliers, busy on
every cycle. The sigma product and the two groups of squarers stay below half, because
they belong to the input and the update path, which a four-stream subcarrier uses once per
column.

.. list-table:: Stores
   :header-rows: 1
   :widths: 30 35 35

   * - Store
     - Large build
     - Small build
   * - Wait FIFO of the input stage
     - 6 matrices of 548 bits, flops
     - 6 matrices of 164 bits, flops
   * - Column store (``dvr_ram_2p``)
     - 2 banks of 64 columns of 384 bits, 12 macros of 2P 64x32 each
     - 1 bank of 32 columns of 192 bits, 6 macros of 2P 64x32
   * - Row store (``dvr_ram_2p``)
     - 64 row words of 493 bits, 16 macros of 2P 64x32
     - 32 row words of 331 bits, 11 macros of 2P 64x32
   * - Step registers
     - per step ``q``, its job and its row word
     - per step ``q``, its job and its row word

A matrix waits 9 cycles in the FIFO for its sigma, so at most 5 are queued (one stream, a
subcarrier every 2 cycles). The FIFO keeps its words in flops (``USE_RAM`` is 0). In a
``dvr_ram_2p`` its 6 x 548 bits would need 18 macros of 2P 64x32, more than three times the
area of the flops, so the wrapper would leave them in flops as well.

A subcarrier takes N_ss consecutive addresses in both stores from its first column word until
its last row is read, the column of stream ``s`` at ``base + s`` and the row of step ``k`` at
``base + k``. The base moves on by N_ss per subcarrier and starts again at 0 when the
subcarrier's N_ss words would pass the top of the stores, which also covers a pass with more
streams than the one before. An address is then reused after at least 126 cycles in the
large build and 64 in the small one, while a subcarrier
stays at most 94 cycles (42 in the small build). The column store is split into two banks because a four-stream subcarrier needs up
to 16 column reads in 8 cycles. In basic mode step k reads its bank and writes its updated
columns to the bank of step k + 1. In beamformed mode the input columns are written to both
banks. The row words have a store of their own, because its reads and writes would not fit
into the ports of the column banks.

Synthesis
---------

At the large-build parameters (``make synth SYN_TOPS=dvr_mimo_prep``) the prep comes to the
figures below, with 4.6 ns of setup slack at the slow corner. The worst path squares ``r``
of a beamformed step and adds it to the residual in one cycle. The hold misses are at the
SRAM macro pins, as everywhere in the design.

.. list-table::
   :header-rows: 1
   :widths: 28 16 12 12 32

   * - Part
     - Cells
     - mm2
     - Flops
     - Macros and multipliers
   * - Whole prep
     - 393,458
     - 7.24
     - 33,881
     - 40 macros of 64 x 32, 88 multipliers
   * - QR datapath (``u_qr``)
     - 266,681
     - 5.46
     - 19,267
     - all 40 macros, 59 multipliers
   * - Row stage (``u_row``)
     - 73,162
     - 1.01
     - 7,506
     - 25 multipliers
   * - Wait FIFO (``u_wait``)
     - 24,820
     - 0.40
     - 4,960
     - none
   * - Sigma ``dvr_rsqrt`` (``u_sigma``)
     - 6,116
     - 0.07
     - 355
     - 3 multipliers

Flushes
-------

Prep has no flush input. A subcarrier that is inside prep when its tag is flushed goes on
through every stage, and its rows are written with its tag. The chest withholds its beat in
the flush cycle itself, so nothing of the tag enters prep from then on. The detector has dropped the tag
by then and never asks for those rows. The chest stops sending a flushed pass, so prep can
see a pass end without its last subcarrier. This leaves nothing behind in prep, because a pass
is recognised by its subcarrier 0 and not by the ``last`` of the pass before it.

When a packet closes early, the store keeps ``wr_tag``, ``wr_legacy`` and ``rows_written`` of
its last pass, cut or complete, until the next pass writes its first row. That pass can belong to a later packet with the same tag,
because tags come round after four packets and a packet that times out in acquisition never
reaches the chest. Only legacy rows can be met this way. A packet's data vectors come after
its own header, whose legacy pass has replaced whatever was in the store. For a header vector
the first row of the new pass wins the race by a fixed margin, so no vector reads the rows
of the old packet. The detector takes a header vector only after the tracker's phase of
header symbol 0, and the tracker waits for the legacy pilot set, which the chest hands over
on ``chmat`` just ahead of data beat 0. Prep is empty by then, because the chest's sum pass
for the new packet alone takes longer than the last row of the pass before. Counted from the
fourth pilot beat:

.. list-table::
   :header-rows: 1
   :widths: 52 24 24

   * - Event
     - Small build
     - Large build
   * - Data beat 0 taken by prep
     - 2
     - 2
   * - New pass in ``wr_tag``, ``wr_legacy`` and ``rows_written``
     - 48
     - 48
   * - Tracker strobe of header symbol 0 (``corr_valid``)
     - 51
     - 59
   * - First header vector at the detector
     - 56
     - 64

This leaves 8 cycles in the small build and 16 in the large one. Only the chest's two reads
for data beat 0 can shorten it, by up to 2 cycles each when both other readers of the FD
buffer ask at once, so at least 4 and 12 cycles remain. Every other wait makes the header
later. Note that a faster tracker
or reader, or a longer one-stream plan, must keep the first row ahead of the header vector.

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

While a subcarrier is inside prep, ``chmat.ready`` is high only in the first cycle of every
frame of 2 x N_ss cycles, and only for a transfer with the stream count and mode of the
subcarriers inside. An empty prep has ``ready`` high. A source that keeps ``valid`` high
therefore gets exactly one subcarrier every 2 x N_ss cycles. Transfers with ``pilot`` set
are taken whenever ``ready`` is high and dropped. ``ready`` depends on ``nss_m1`` and
``beamformed`` of the transfer, which the chest drives from registers.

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
     - ``noise_t``, a 16-bit mantissa M and a signed 7-bit exponent E,
       ``sigma^2 = M x 2^E`` bin LSB squared with E at most 12. M = 0 is taken as no noise,
       which makes the SINR saturate.

Inside, column entries are signed 24 bits with 6 fraction bits, norms are unsigned 50 bits
with 12 fraction bits and ``q`` is Q1.15. The Microarchitecture page weighs these widths
against the implementation-loss budget under Prep word widths. For sigma the
rsqrt takes the 17-bit radicand ``a``, which is M for an even E and 2M for an odd one, so that
``sigma^2 = a x 2^(2h)`` with ``h = floor(E / 2)``. Sigma is then ``a * m >> (9 - h - e)``
from the ``dvr_rsqrt`` result ``(m, e)``, rounded half up. Every rounding in the unit is half
up, and every narrowing saturates.

The MSE ``sigma^2 / r_ii^2`` is ``M`` times the square of the 1/sqrt mantissa of the pivot
norm, shifted by E, and the row stage's denominator takes ``sigma^2`` as ``M`` shifted left by
``E + 12`` (right, rounded, when that is negative). Any variance the chest can send (sigma up
to 16,384 LSB) is used without clipping, and at every level it keeps the 16 bits of its
mantissa.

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

Coefficient store
-----------------

``dvr_coef_store`` holds 48 x ``NUM_STREAMS`` rows in a ``dvr_ram_2p`` with ``OUT_REG`` set,
so ``rd_row`` and ``rd_data_valid`` come 2 cycles after ``rd_valid``. In synthesis the 192
rows of 280 bits of the large build take nine 2P 256x32 macros, and the 96 rows of 152 bits of
the small build take five. ``rows_written`` counts the rows written since the last row with
``wr_first``, that is within the current pass. A read and a write of one address in the same
cycle return the old row. Prep must not start a pass while the detector still reads the
previous one, because both share the store.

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
   * - Accept to last row written
     - 45 to 123 cycles
     - 45 to 71 cycles

The latency follows from the plan (see Plans above), 45 cycles with one stream, 123 with
four basic streams and 87 with four beamformed streams. In the ``large_lowsnr`` and
``small_lowsnr`` cases, with the accepts and row writes logged, every subcarrier took
exactly the figure of its plan. A four-stream
basic subcarrier takes 5 cycles more than with one step stage per QR step, and every other
configuration takes fewer. The budget row of the microarchitecture carries the figures.

Verification
------------

The bench ``dv/tb/mimo`` drives prep, the store, the FD buffer and ``dvr_mimo_det`` together.
``gen.py``
draws the channels, quantizes them to ``chan_t`` and the noise variance to its format, and
runs ``prep_basic`` or ``prep_beamformed`` on exactly these values. Each case has 16 packets
with 1 to ``NUM_STREAMS`` streams in both modes, with well-conditioned (condition number below
4) and random channels, and in basic mode also near-singular ones. The SNR of a packet is
drawn from 18 to 30 dB. The cases ``large_lowsnr`` and ``small_lowsnr`` draw it from 4 to 6 dB
instead, which puts every noise variance above 2^20 squared LSBs (1.8 to 3.9 million with
the seeds in ``runs``, exponents 5 to 7), and ``gen.py`` stops if one is not. The mantissas
of odd packets lie under 2^15, as many of the chest's do. In the near-singular packets, subcarriers 12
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
the input spacing, the frame and configuration rules of the input, room in the wait FIFO,
the row address range, and that a pass starts at subcarrier 0 and runs in order within one
tag, with its first row marked. The checker ``dv/chk/dvr_mimo_prep_qr_chk.sv`` asserts on
the QR datapath that at most one operation uses the 1/sqrt, the scaler, each bank's read and
write port, each lane and the row store in any cycle, that a step's job is replaced only
after its reads, that a basic step starts with a complete list from one subcarrier, that
every product with ``q`` and every row word use the ``q`` of their own job, that a
subcarrier's words stay below the top of the stores, and that no store word is written, read
or released outside the time from its subcarrier's first column word to its last row read.
Most of these checks span several stages, so the checker is bound to ``dvr_mimo_prep_qr`` and
reaches into a stage for the few signals that stay inside it (the step starts, the reads of
a step, the update start and the row store's ports).
The top-level checker also asserts that every subcarrier reaches the QR datapath and has its
last row read at the cycles of its plan. It also checks that the rows leave in QR order on
consecutive cycles. The plan generator checks the same collision rules before it writes the
plan. A four-stream basic plan with its step gap shortened by one cycle was seen to fail the
bank read check (``a_one_read``) in ``large_lowsnr``.

The ``pass_drop``, ``pass_drop_pilots`` and ``pass_mode`` cases of the mimo bench offer a
subcarrier of a new stream count or mode while prep is busy, so they wait on the drain. The
cover point ``c_drain`` of the checker counts the cycles spent waiting (640 in
``large_pass_drop``, 300 in ``large_pass_mode``, 115 in ``small_pass_mode``), and the rows of
the new pass are checked as in every case.

After the fold, the rows of all twelve cases were compared with those of the unfolded prep
(one step stage per QR step) and are identical, in the same order.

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
``wr_legacy`` and ``rows_written``. ``ready`` must be high whenever every row of the
subcarriers taken has been written, and within 24 cycles of a subcarrier taken, when one is
surely still inside, it must be high exactly in the first cycle of a frame and for the stream
count and mode inside. Within a pass, and into a pass of the same stream count and mode, a
beat is taken at the first frame start after the source's idle cycles. The cases are:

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
Every case passes in both builds. The ``pass_drop`` and ``pass_mode`` cases failed on the
prep with one stage per QR step, whose shorter jobs of a new pass caught up with the pass
before, and pass since the drain at a change of stream count or mode.

The pivot scaler has a bench of its own, ``dv/tb/mimo_scale``, with the cases ``small``
(``NUM_ROWS`` 4) and ``large`` (``NUM_ROWS`` 8). Its ``gen.py`` writes 6,000 columns with
their 1/sqrt words and the exact q of every entry, the product shifted right by ``ENTRY_FRAC
- exp`` bits, rounded half up and saturated to ``CH_W`` bits. The entries are drawn full
range, log-uniform and at the edges of ``entry_t``. Every exponent from -128 to 29 appears
eight times, 60 columns carry the zero-pivot word (mantissa 0, exponent 127), and the rest
have exponents from -20 to 7, which covers every nonzero pivot norm. The columns arrive
every other cycle or slower, and the bench checks q, its sum and its difference two cycles
after each column. Exponents from 30 to 126 are left out because the package's 64-bit left
shift wraps there, and no pivot norm gives them.
