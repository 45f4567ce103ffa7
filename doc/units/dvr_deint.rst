dvr_deint
=========

``dvr_deint`` turns one stream's LLRs from the demapper into trellis steps for
``dvr_viterbi``. It undoes the interleaver of one OFDM symbol at a time, inserts zero LLRs where
the code was punctured, and marks the first and last step of every code block. The top level
has one instance per stream.

The unit has three symbol buffers. While the read side walks one buffer in encoder order, the
demapper fills the next one, and the third holds a finished symbol that waits its turn. This
lets the decoder run at one step per cycle across symbol boundaries at MCS 7 while the detector
keeps its own pace.

Write side
----------

Subcarriers arrive one per cycle in data subcarrier order, each with ``N_BPSC`` LLRs, and
``last`` marks the 48th of a symbol. A subcarrier is written as one word of six 5-bit LLRs into
the buffer being filled. The LLRs are stored and later sent on exactly as they arrive, with no
scaling or saturation.

The first subcarrier of a symbol also decides which block the symbol belongs to:

* If a block of the same tag is open, the symbol continues it.
* Otherwise, if the tag's parameters are known, the symbol opens a data block of
  ``num_sym`` symbols at the rate of the tag's MCS.
* Otherwise the symbol opens a header block of two symbols at rate 1/2.

Parameters come from ``dvr_pkt_if``. Packet control broadcasts them once the header is decoded,
and they must arrive before the first data subcarrier of the packet, which the packet timing
always gives. The unit keeps ``mcs`` and ``num_sym`` for each of the four tags and forgets them
when the tag's data block ends or the tag is flushed. The stream index and the modulation are
taken from each symbol's first subcarrier.

Read side
---------

The read side produces the coded bits of a symbol in encoder order k = 0 to N_CBPS - 1. The
interleaver sends coded bit k to position r, which lies in data subcarrier ``r / N_BPSC`` at bit
``r mod N_BPSC``. Instead of computing r, counters follow the structure of the permutation.
With the column ``c = k mod 16`` and the row ``k / 16 = N_BPSC g + q``, split into a row group
``g`` (0 to 2) and a bit ``q`` (0 to ``N_BPSC`` - 1), coded bit k sits in

* subcarrier ``(3 c + g - 11 J) mod 48``, with J = 0, 2, 1, 3 for streams 0 to 3,
* bit ``q`` for BPSK and QPSK,
* bit ``2 (q / 2) + ((q + c) mod 2)`` for 16-QAM,
* bit ``3 (q / 3) + ((q - c) mod 3)`` for 64-QAM.

The counters step c first, then q, then g, and ``c mod 3`` has its own counter, so only small
adders and compares are needed. For example, in stream 1 at QPSK, coded bit 17 has c = 1, q = 1
and g = 0, and it is read from subcarrier (3 + 0 - 22) mod 48 = 29, bit 1.

Each cycle the read side builds one trellis step. At rate 1/2 the step takes two coded bits
(A and B). At 2/3 the steps alternate between A and B, and A alone with B zero. At 3/4 the
pattern over three steps is A and B, A alone, then B alone. The pattern restarts with every
symbol. When a step takes two coded bits, they always lie in subcarriers of opposite parity.
Consecutive coded bits lie 3 or 45 subcarriers apart, except where ``g`` advances, and no step
pairs a bit with the first bit of a new row group. The buffers are therefore split into two banks by subcarrier parity, and each bank sees at most
one read per cycle. The testbench checks this property on every step with an assertion.

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Store
     - Size
     - Organization
   * - bank 0, bank 1
     - 72 x 30 bits each
     - ``dvr_ram_2p`` with the output register. One word is one subcarrier (six LLRs, unused
       ones as received). Address ``24 x buffer + d / 2`` for data subcarrier ``d``, bank
       ``d mod 2``.

In synthesis each bank (2,160 bits) is one 2P 256x32 macro in both builds, because the macro
takes less area than the bank would in flops (see Common blocks, RAM wrappers).

Reads take two cycles including the output register, and the selected LLRs then go into an
8-entry ``dvr_fifo`` of 14-bit words in flops. A step is issued only when the count of issued
steps not yet delivered is below 8, so the FIFO never fills and the output keeps one step per
cycle.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 18 64

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``pkt``
     - ``dvr_pkt_if.unit``
     - ``param_valid`` with ``param_tag``, of which ``param.mcs`` and ``param.num_sym`` are used,
       and ``flush_valid`` with ``flush_tag``
   * - ``llr``
     - ``dvr_llr_if.dst``
     - One data subcarrier per transfer, bit 0 in ``data[0]``. ``modulation``, ``stream`` and
       ``tag`` must hold for a whole symbol, and ``last`` is set on subcarrier 47. After the
       cycle of a flush, only the rest of a symbol that the flush cut may come for its tag.
   * - ``trellis``
     - ``dvr_trellis_if.src``
     - One step per transfer, ``llr[0]`` for g0 and ``llr[1]`` for g1, zero where punctured.
       ``first`` is set on a block's first step and ``last`` on its final step.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Figure
     - Value
     - Measured in
   * - Input rate while a buffer is free
     - 1 subcarrier per cycle
     - by design, ``ready`` follows the fill buffer
   * - Output rate
     - 1 step per cycle
     - ``deint.stream``: 29 blocks of 48 or more steps per symbol with no idle cycle
   * - Last subcarrier of a block's first symbol accepted to its first step on ``trellis``, read
       side idle
     - 4 cycles
     - ``deint.stream`` (least value over 50 blocks)

At MCS 7 a symbol takes 216 cycles to read and 48 to write. The read side moves to the next
buffer on the cycle after it issued the last step of a symbol, so a block shows no gap at
symbol boundaries once its second symbol is written.

Flushes
-------

A flush of a tag clears its parameters and drops every full buffer of that tag, including the
one being read. At most 8 steps of the flushed tag, which were already issued, leave after
``flush_valid``. The block then ends without a ``last`` step, and the decoder abandons it at the
next ``first``. If the flushed tag is the one being written, the partial symbol is dropped, and
any further subcarriers of that tag are accepted and dropped up to the symbol's ``last`` or
until a subcarrier of another tag arrives.

Nothing else of a flushed tag reaches us after the flush cycle. The detector withdraws the tag
at once, and the demapper drops the tag's subcarriers from all four of its stages at the flush
(see ``dvr_demap``). Only the demapper's output register can still offer one in the flush cycle
itself, for example the first header subcarrier of a packet preempted just before its header
was equalized. If the fill buffer has room we take it and drop it together with the rest of its
symbol as above. If the fill buffer is full we leave it, and the demapper drops it at that
edge, as it does with whatever else it holds of the tag. No cycle count is involved, so a
demapper whose output is held for any time after the flush behaves the same.

``llr.ready`` is high when the fill buffer is free or the offered subcarrier's tag is being
dropped. It comes from our own registers and the offered tag only, never from ``flush_valid``
or ``flush_tag``. Through the demapper's stage enables it reaches the detector's FIFO pop in
the same cycle, so a flush compare in it would make a combinational path from packet control
through three units.

Since the detector never sends the rest of a cut symbol, a stream that sees no other tag
afterwards would keep dropping that tag. A parameter broadcast for the tag therefore ends its
drop, because the tag is then in use again, and its data symbols only come after the broadcast.
The source must not send a symbol of a tag while that tag's parameters are broadcast, which the
packet timing gives.

Verification
------------

The testbench ``dv/tb/deint`` sends packets for every MCS and each stream index 0 to 3, with
one to three symbols each. Stream 0 packets start with a two-symbol header block. LLRs are random
in -15 to +15 with some zeros. The expected steps are the model's ``deinterleave`` of each symbol
followed by its ``depuncture`` of the block. Five packets are flushed in the middle of a symbol
or after their last symbol. A flushed packet may deliver any prefix of its steps, and the
testbench fails if more than 8 of its steps leave after the flush. After a reset in mid-traffic
the testbench drops every packet not yet delivered in full and restarts at the next packet,
parameters included. The case ``late_flush`` adds four packets flushed before any of their
subcarriers arrived, each with the first subcarrier of a new symbol of the flushed tag on the
input in the flush cycle, as the demapper's output can hold it, and then a normal packet. That
subcarrier must be dropped, or it opens a symbol that the next packet's subcarriers run into
and the checker's ``a_last_position`` assertion fails. The case ends with a stream-1 symbol cut
after 20 subcarriers, whose rest never comes, and the same tag in use again with new
parameters and nothing of another tag in between. Before the broadcast ended the drop, the new
packet lost its first symbol. In ``late_flush`` the fill buffer has room at every such flush,
so the subcarrier is taken. The case ``late_full`` runs the same packets with the output
stalled on 80% of cycles, so the buffer is full at each of these flushes and the testbench,
standing in for the demapper, withdraws the subcarrier after the flush cycle. It fails if no
flush meets a full buffer. Subcarriers held back longer than the flush cycle are the
demapper's to drop, and its bench checks that in the case ``flush``.

The case ``ready_cone`` checks the rule on ``ready`` in the netlist. It elaborates
``dvr_deint`` and ``dvr_demap`` in Yosys, maps them to gates, and walks back from ``llr.ready``
and ``soft_in.ready`` through logic to the unit inputs, stopping at registers and synchronous
memory reads. The case fails if ``pkt.flush_valid`` or ``pkt.flush_tag`` lies in either cone,
if a cone misses the input it must hold (``llr.tag`` and ``llr_out.ready``), or if Yosys does
not run, and then runs the ``stream`` packets. Because the demapper's ``soft_in.ready`` depends
on nothing but its own registers and ``llr_out.ready``, the two cones together show that no
flush input reaches the detector's pop in the same cycle.

The bound checker ``dvr_deint_chk`` holds the handshake, symbol length, buffer, bank and
output space assertions. A waiting input subcarrier may go away only in the cycle of its tag's
flush. The checker also counts the idle output cycles inside a block once its first symbol has
been read, by the block's modulation, and prints them at the end of a run. In
``top_e2e.max_packet_large`` (4,095 bytes, four streams, MCS 7, short guard) the 64-QAM blocks
of all four streams show none, and stream 0's header block shows 24, because its second
symbol is still being written when the first has been read. The proof in ``dv/formal`` shows that no subcarrier is written into a buffer between the
first and the last read of its symbol, under any flush and output stall, with a source that
may drop a waiting subcarrier when its tag is flushed.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Case
     - Stalls
     - Result
   * - ``stream``
     - none, plus the no-idle-cycle check
     - all 7,752 steps of the 50 unflushed blocks equal
   * - ``stalls``
     - 30% input, 30% output
     - all steps equal
   * - ``out_stalls``
     - 70% output
     - all steps equal
   * - ``in_stalls``
     - 70% input
     - all steps equal
   * - ``resets``
     - 20% input, 30% output, a reset every 1,999 cycles
     - 4 resets, all delivered steps equal
   * - ``late_flush``
     - 70% input except on subcarriers in a flush cycle, 30% output
     - all 9,232 delivered steps equal, the 4 flush-cycle subcarriers taken and dropped
   * - ``late_full``
     - none on input, 80% output
     - all 8,913 delivered steps equal, the 4 flush-cycle subcarriers left to the demapper
   * - ``ready_cone``
     - none, plus the no-idle-cycle check
     - no flush input in either ``ready`` cone (``llr.tag`` for ``llr.ready``,
       ``llr_out.ready`` and ``rst_n`` for ``soft_in.ready``), all steps equal
