dvr_hdr
=======

``dvr_hdr`` checks the packet header. It receives the 48 decoded header bits of stream 0 from
the stream 0 Viterbi decoder, bit 0 first, and returns one header result per header with the
packet's tag. Along with the result it gives the two per-packet values that packet control
needs to sequence the rest of the packet: the number of data symbols N_SYM and the number of
stream training symbols N_LTF.

The unit takes one bit per cycle while it collects. The CRC-8 register is updated with bits 0
to 33 as they arrive, and every bit is written into a 48-bit header register at its index.
After the last bit the unit computes the result and the symbol count, which takes 13 cycles,
and then reports.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Port
     - Dir
     - Description
   * - ``NUM_STREAMS``
     - param
     - Streams of the build (1 to 4)
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``bits_in``
     - in
     - ``dvr_bits_if.dst``: header bits of stream 0 with last on bit 47 and the tag
   * - ``pkt``
     - in
     - ``dvr_pkt_if.unit``: only the flush is used
   * - ``chain_mask``
     - in
     - Enabled receive chains, one bit per chain. Chains above ``NUM_CHAINS`` must be 0.
   * - ``result``
     - out
     - ``dvr_event_if.src`` with ``DATA_W = $bits(hdr_result_t)``: one-cycle event carrying
       ``hdr_result_t`` and the tag
   * - ``num_sym``
     - out
     - N_SYM (11 bits), valid with ``result.valid`` and held until the next header ends
   * - ``num_ltf``
     - out
     - N_LTF (1, 2 or 4), valid with ``result.valid`` and held until the next header ends

Result
------

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Field
     - Value
   * - ``fields``
     - Header bits 0 to 29 as received, in the layout of ``hdr_fields_t`` (LENGTH in the
       low 12 bits, SEED in the top 7), whatever the CRC result
   * - ``crc_ok``
     - The received CRC-8 (bits 34 to 41, bit 7 first) equals the CRC-8 of bits 0 to 33, and
       all 48 bits were received
   * - ``supported``
     - None of the rules below holds. This is independent of ``crc_ok``, so packet control
       must test both.

A header is unsupported when any of these holds:

* MCS is above 7.
* The LDPC, STBC or 40 MHz bit is set.
* N_ss is above ``NUM_STREAMS``.
* N_ss is above the number of ones in ``chain_mask``.
* LENGTH is below 5.
* SEED is 0.

The reserved bits 30 to 33 enter the CRC but are otherwise ignored, and the tail bits are not
checked. ``chain_mask`` is sampled in the cycle the last bit is taken.

Symbol count
------------

N_SYM = ceil((8 LENGTH + 6 N_ss) / (N_ss N_DBPS)). We avoid a divider by computing the
dividend ``a = 8 LENGTH + 6 N_ss + b - 1`` and the divisor ``b = N_ss N_DBPS`` in the cycle
of the last bit, and then running an 11-step restoring division, one quotient bit per cycle
from the most significant down. In step k (k = 10 down to 0) the unit subtracts ``b << k``
from the partial remainder, keeps the difference when it is not negative, and shifts the
outcome bit into ``num_sym``. The dividend is at most 33,647 and the divisor at least 24, so
11 quotient bits always suffice, and the largest count (LENGTH 4,095 at MCS 0 with one
stream) is 1,366.

For example, LENGTH 100 at MCS 3 with 2 streams gives ``b = 144`` and ``a = 800 + 12 + 143 =
955``, so N_SYM = 6. The count is computed for every header with MCS 0 to 7, but it is only
meaningful when the header is supported. For MCS above 7 the low three bits of MCS select the
table row.

N_LTF is 1, 2, 4 or 4 for N_ss = 1 to 4 (``ltf_count`` in ``dvr_pkg``).

Timing
------

``bits_in.ready`` is high while the unit collects and low for the 12 cycles after the last
bit (11 division steps and one to report). ``result`` is a one-cycle pulse 13 cycles after
the cycle in which the last bit was taken, when ``bits_in.ready`` is already high again. The header ends at the
bit that carries ``last`` or at the 48th bit, whichever comes first. If ``last`` comes early
the unit still reports, with ``crc_ok`` low and fields that may be incomplete.

Flush
-----

A flush whose tag matches the header in progress, or that arrives while the result is being
computed, drops the header and no result is reported. A bit taken in the same cycle as the
flush is dropped with it, also when it is bit 0 of the flushed tag. The decoder is flushed at
the same time and must not send further bits of the flushed tag, because the unit has no way
to tell them from the start of a new header. Flushes of other tags are ignored.

Reset drops a header in progress and a result being computed. ``bits_in.ready`` is low while
``rst_n`` is low.

Verification
------------

The testbench (``dv/tb/hdr``) feeds headers from ``phy.header_bits`` with random gaps between
bits and compares every result with ``phy.parse_header``, ``phy.header_supported``,
``phy.n_sym`` and ``phy.n_ltf``. It covers valid headers over every MCS, stream count, guard,
beamformed bit and seed, a flip of each of the 48 bits, each unsupported code point alone
(MCS 8 to 15, LDPC, STBC, 40 MHz, too many streams, every chain mask, LENGTH 0 to 4, SEED 0),
a symbol-count sweep over every MCS and stream count at the lengths where the count steps,
their neighbours and LENGTH 5 and 4,095, and flushes of the own tag at bits 0, 1, 20, 33 and
47 and of another tag. The case ``large`` runs with ``NUM_STREAMS`` = 4 and ``small`` with 2
and no gaps. The case ``reset`` pulls ``rst_n`` low in the middle of a header, expects no
result for it and no result pulse during reset, and offers the next header in the first cycle
after reset.
``dvr_hdr_chk`` checks that ``last`` comes on bit 47, that the result is a single pulse no
later than 16 cycles after the last bit, that N_LTF matches the stream count, and that for a
supported header N_SYM symbols hold the payload and tail bits while N_SYM - 1 do not.
