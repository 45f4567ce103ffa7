dvr_viterbi
===========

``dvr_viterbi`` decodes one stream of the K = 7 code (generators 133 and 171 octal) at one
trellis step per cycle. The top level has one instance per stream, and the stream 0 instance
also decodes the header. It takes depunctured rate-1/2 steps from ``dvr_deint`` and returns the
decoded bits of every block in order, the six tail bits included. Its output equals the
reference model's decoder in sliding-window mode with the same traceback depth, bit for bit.
The depth is 96 steps. With 64, rate-3/4 64-QAM blocks lost bits that the model's full
traceback decodes from the same LLRs (F14 in the design review).

All 64 add-compare-select units work in parallel, and the survivors are kept by register
exchange, so nothing is stored in RAM and no traceback loop runs in the steady state. A new
block can start on the cycle after the previous block's last step.

Trellis and metrics
-------------------

The state is the last six input bits with the newest in the MSB, so input bit ``b`` takes state
``s`` to ``(b << 5) | (s >> 1)``. State ``s'`` has the predecessors ``2 (s' mod 32)`` (the lower)
and that plus one. The branch metric is the sum of ``+llr`` for every coded bit of the branch
that is 1 and ``-llr`` for every coded bit that is 0, and the path metric is maximized. On a tie
the lower predecessor wins, and the decision bit of a state is 1 when the upper one won.

Path metrics are 10-bit two's complement numbers that are allowed to wrap. Two metrics are
compared through the sign of their 10-bit difference, which gives the true order as long as
the true difference stays below 512. With LLRs of at most 16 in magnitude a branch metric is
at most 32 in magnitude. Every state can be reached from the best state six steps earlier, so
no metric falls more than 12 x 32 = 384 below the best one, and two ACS candidates differ by at
most 384 + 64 = 448. No subtraction or rescaling step is needed.

The first step of a block (``first`` set) treats every incoming metric as zero. During the
first six steps of a block only the lower predecessor of each state is reachable from state 0,
so the ACS units are forced to take it. This gives the same decisions for every reachable state
as the model, which starts the unreachable states far below any reachable metric.

Survivors and output
--------------------

Each state keeps a path register of D - 5 bits, where D is ``TRACEBACK_DEPTH``. The six newest
bits of a path are the state index itself, so the register only holds the older bits, and the
bit shifted in is exactly the winning decision. After step t, bit 0 of the register of state s
is the input bit of step t - 6 on the survivor of s, and its oldest bit is that of step t - D.

Bits leave in two ways:

* Sliding window. For every step t with D <= t < n - 1 in a block of n steps, a search finds
  the state with the largest metric after step t, lowest index on a tie, and outputs the oldest
  bit of its path register, which is the input bit of step t - D. The search is a tree of 63
  comparators in three register stages, and each node carries the path bit of its winner, so
  the bit comes out together with the result.
* Final traceback. The last step of a block copies the path register of state 0 into a flush
  register together with six zero bits for the tail. The flush register then gives the
  remaining min(n, D + 1) bits, oldest first, one per cycle, and ``last`` is set on the final
  one.

For example, a block of 100 steps with D = 64 gives bits 0 to 34 from the search at steps 64
to 98, and its last step gives bits 35 to 99 from state 0. A block of 48 steps (the header)
gives all its bits from state 0.

Flow control
------------

Bits pass through a 16-entry output FIFO built on ``dvr_fifo``. A counter holds the bits that
are in the search pipeline, the flush register and the FIFO. The input is held off under these
rules:

* A step that will produce a search bit is accepted only when the counter is below
  ``OUT_DEPTH`` and the previous block's flush is idle or has at most 4 bits left, which it
  writes before the new bit leaves the search pipeline.
* A block's last step is accepted only when the previous flush has finished.
* Every other step is accepted at once.

No bit is ever dropped. Note that ``trellis.ready`` depends on ``trellis.last`` and on the
position in the block. With the output ready the decoder never holds a step off, except for a
last step that arrives before the previous block's flush is done. That happens only for a block
shorter than D + 5 steps that directly follows another block, and it waits at most D + 5
cycles.

Ports and parameters
--------------------

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Port
     - Direction
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``trellis``
     - ``dvr_trellis_if.dst``
     - One step per transfer. ``llr[0]`` is the g0 (A) LLR and ``llr[1]`` the g1 (B) LLR,
       5-bit two's complement, zero where punctured. ``first`` marks a block's first step and
       ``last`` its final tail step. ``tag`` is passed through to the bits.
   * - ``bits``
     - ``dvr_bits_if.src``
     - Decoded bits in order, ``last`` on the final bit of each block, with the block's tag

.. list-table::
   :header-rows: 1
   :widths: 25 12 63

   * - Parameter
     - Default
     - Description
   * - ``TRACEBACK_DEPTH``
     - 96
     - D, the sliding-window depth. Path registers are D - 5 bits and the flush is D + 1 bits.
   * - ``OUT_DEPTH``
     - 16
     - Output FIFO entries, at least 8 for full throughput

A block without ``last`` is abandoned when the next ``first`` arrives. Its bits up to that
point have already left, and the rest of it never does.

Timing
------

.. list-table::
   :header-rows: 1
   :widths: 45 25 30

   * - Figure
     - Value
     - Measured in
   * - Throughput
     - 1 step per cycle
     - ``viterbi.rate12``, ``rate23``, ``rate34``: no stall cycle
   * - Step t + D accepted to bit t on ``bits``
     - 5 cycles
     - by design (4 pipeline stages and the FIFO)
   * - Last step accepted to last bit on ``bits``, D = 96
     - 101 cycles
     - ``viterbi.rate12``, ``rate23``, ``rate34``
   * - Last step accepted to last bit on ``bits``, D = 64
     - 69 cycles
     - ``viterbi.rate34_depth64``
   * - Last step accepted to last bit, block of n <= D steps
     - n + 4 cycles
     - ``viterbi.short_blocks`` (10 to 101 cycles)

The final traceback must finish within 150 cycles of the last step, which D = 64 and D = 96
meet. The decoder holds about 6,900 flip-flops with D = 96, of which 5,824 are path registers
and 640 path metrics (about 4,800 and 3,776 with D = 64). Every ACS unit is one 10-bit adder, one 10-bit subtractor and a
multiplexer between registers, and each search stage is two comparator levels.

Verification
------------

The testbench ``dv/tb/viterbi`` encodes random data in tail-terminated blocks with the model's
encoder, punctures it, adds Gaussian noise to the BPSK values, quantizes the LLRs to 5 bits
(1.0 at 8, saturated to +-15) and depunctures them with the model. The expected bits are the
model decoder's output in sliding-window mode with the same depth on the identical LLRs.
``qam64_full_traceback`` instead maps rate-3/4 blocks to 64-QAM, gives every subcarrier its own
Rayleigh-faded SINR around 23 dB, demaps and deinterleaves with the model, and expects the
model's full traceback. On its 43,200 steps the model's 64-step window differs from the full
traceback in 6 bits and the 96-step window in none. Blocks run back to back with no idle cycle between them. After a reset in mid-traffic the testbench
drops every bit not yet delivered and restarts at the next block. The bound checker ``dvr_viterbi_chk`` holds
the handshake, framing, output space and ordering assertions.

.. list-table::
   :header-rows: 1
   :widths: 24 46 30

   * - Case
     - Stimulus
     - Result
   * - ``rate12``
     - 11,790 steps in 8 blocks, rate 1/2, output always ready
     - all bits equal, 11,790 steps in 11,790 cycles
   * - ``rate23``
     - 10,788 steps in 5 blocks, rate 2/3
     - all bits equal, no stall
   * - ``rate34``
     - 10,434 steps in 7 blocks, rate 3/4
     - all bits equal, no stall
   * - ``rate34_depth96``
     - as ``rate34`` with D = 96 set explicitly
     - all bits equal, no stall
   * - ``rate34_depth64``
     - 10,272 steps in 7 blocks, rate 3/4, D = 64
     - all bits equal, no stall
   * - ``qam64_full_traceback``
     - 43,200 steps in 10 blocks of 20 rate-3/4 64-QAM symbols, expected bits from the full
       traceback
     - all bits equal, no stall. Fails with D = 64 (first at bit 2,259)
   * - ``short_blocks``
     - 16 blocks from 6 to 2,454 steps, rate 2/3
     - all bits equal, 130 stall cycles behind short blocks
   * - ``backpressure``
     - as ``short_blocks`` at rate 3/4, 20% input gaps, 40% output stalls
     - all bits equal
   * - ``heavy_backpressure``
     - rate 1/2, 5% input gaps, 80% output stalls
     - all bits equal
   * - ``noisy``
     - rate 1/2 with the noise raised until most LLRs saturate, to stretch the metric spread
     - all bits equal, no stall
   * - ``resets``
     - as ``backpressure`` with 30% output stalls and a reset every 2,503 cycles, the next
       block presented in the first cycle out of reset
     - 6,805 bits of 14 blocks equal, 4 resets

The decoded bits differ from the transmitted data in 1% to 5% of places at the chosen noise
levels (half of them in ``noisy``), so the survivor paths do change and the comparison is not
a trivial one. With the path metrics cut to 9 bits (tried with the earlier 64-step default), ``rate12``, ``rate34``, ``rate34_depth96`` and ``noisy``
still pass, and with 8 bits all but ``rate34`` fail, so the 10-bit width has one bit of margin
over what the tests reach.
