Common blocks
=============

These blocks are shared by the units of the receiver. Every one of them runs on ``clk``
with the synchronous active-low reset ``rst_n``, and only control state (valid bits, counts
and pointers) is reset. The arithmetic blocks are pipelines that take one input per cycle
whenever ``in_valid`` is high and never stall. Each of them carries an ``in_user`` word
alongside the sample and returns it unchanged on ``out_user``, which is the easy way to keep
tags or indices lined up with results.

RAM wrappers
------------

The units keep their RAMs in ``dvr_ram_1p`` or ``dvr_ram_2p``. In simulation, lint and the
elaboration check the wrappers hold a plain array. When ``DVR_SRAM_MACROS`` is defined (the
synthesis flow does this), the wrapper builds its array either from IHP SG13G2 SRAM macros or
from flops, by the size ``WIDTH x DEPTH``:

* An array of more than 4,096 bits is always built from macros.
* An array of 2,048 to 4,096 bits is built from macros when the best macro tiling (see Macro
  build below) takes less area than the array would take in flops. The flops are counted at
  84 um2 per bit, which includes the write decoder and the read multiplexer.
* An array of less than 2,048 bits stays in flops.

For example, a deinterleaver bank of 72 x 30 bits (2,160 bits) would take 181,440 um2 in flops,
so it becomes one 2P 256x32 macro of 96,267 um2. A shallow and wide array of 6 x 548 bits
(3,288 bits) would need eighteen 2P 64x32 macros, more than three times its 276,192 um2 in
flops, so it stays in flops.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 20 15 65

   * - Parameter
     - Default
     - Meaning
   * - ``WIDTH``
     - 32
     - Word width in bits
   * - ``DEPTH``
     - 256
     - Number of words, any value of 2 or more
   * - ``OUT_REG``
     - 0
     - Adds a register after the read data, so the read latency becomes 2

``ADDR_W`` is ``$clog2(DEPTH)``.

.. list-table:: ``dvr_ram_2p`` ports
   :header-rows: 1
   :widths: 20 10 70

   * - Port
     - Dir
     - Description
   * - ``wr_en``, ``wr_addr``, ``wr_data``
     - in
     - Write port
   * - ``rd_en``, ``rd_addr``
     - in
     - Read port
   * - ``rd_data``
     - out
     - Read word, valid 1 cycle after ``rd_en`` (2 with ``OUT_REG``)

.. list-table:: ``dvr_ram_1p`` ports
   :header-rows: 1
   :widths: 20 10 70

   * - Port
     - Dir
     - Description
   * - ``en``, ``we``, ``addr``
     - in
     - ``en`` with ``we`` writes, ``en`` alone reads
   * - ``wdata``
     - in
     - Write word
   * - ``rdata``
     - out
     - Read word, valid 1 cycle after the read (2 with ``OUT_REG``)

The read data holds its value until the next read, and write cycles do not change it. When
``dvr_ram_2p`` reads and writes the same address in one cycle, the read returns the old word
and the new word is seen by the next read. For example, with address 5 holding ``A``, a cycle
that writes ``B`` to 5 and reads 5 returns ``A``, and a read of 5 in the next cycle returns
``B``.

A reset leaves the arrays as they are. With ``OUT_REG`` it also drops a read issued while
``rst_n`` is low, so the read data keeps the word of the last read before the reset. Without
``OUT_REG`` the read data comes straight from the array, which has no reset, and such a read
goes through as at any other time.

Macro build
~~~~~~~~~~~

The wrapper picks one macro type and tiles it in depth and width. It takes the type whose
tiling has the smallest total area, and it ties the ``*_DLY`` inputs to 1, the bit masks to
all ones and the BIST inputs to 0. ``dvr_ram_2p`` uses the 2-port types
``RM_IHPSG13_2P_*_c2_bm_bist`` and ``RM_IHPSG13_2P_64x32_c2``, which has no bit mask or BIST.
``dvr_ram_1p`` uses the 1-port types ``RM_IHPSG13_1P_*_c2_bm_bist``.

.. list-table:: Macro areas in um2
   :header-rows: 1
   :widths: 30 35 35

   * - Type (words x bits)
     - 2-port
     - 1-port
   * - 64x32
     - 52,621
     - -
   * - 256x8
     - 38,148
     - -
   * - 256x16
     - 57,521
     - 28,127
   * - 256x32
     - 96,267
     - 49,489
   * - 512x8
     - 57,397
     - -
   * - 512x16
     - 88,482
     - 45,309
   * - 512x32
     - 150,650
     - 79,720
   * - 1024x16
     - 155,154
     - 79,674
   * - 1024x32
     - 264,167
     - 140,183
   * - 1024x64
     - -
     - 263,946
   * - 2048x64
     - -
     - 491,634

For example, the 256 x 24-bit window buffer becomes one 256x32 macro, the 192 x 280-bit
coefficient store of the large build becomes a row of nine 256x32 macros, and the memories of
up to 64 words in the design use the 64x32 type, which takes about half the area of a 256x32.
An address narrower than the macro's is padded with zeros. The 2-port macros do not define the
result of a read and a write to the same address in one cycle. To keep the old-data rule, we hold every
write in a register for one cycle and write it to the macro late, and a read of the held
address takes the held word instead of the macro output. The macro outputs take about 7 ns at
the slow corner and then pass a row and bypass multiplexer, so a macro-sized RAM should use
``OUT_REG = 1`` unless its reader registers ``rd_data`` before any logic.

FIFO
----

``dvr_fifo`` is a synchronous FIFO with valid/ready on both sides. Words are kept in flops
or, with ``USE_RAM``, in a ``dvr_ram_2p`` with ``OUT_REG`` set. They are read ahead into an
output queue of two words (three with ``USE_RAM``), and ``out_data`` is taken from the head of
that queue, so every output of the FIFO comes straight from a register. With ``USE_RAM`` the
wrapper's size rule decides between macros and flops in synthesis. The detector's output FIFO
of 48 x 63 bits, for example, becomes two 2P 64x32 macros.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 20 25 55

   * - Parameter
     - Default
     - Meaning
   * - ``WIDTH``
     - 16
     - Word width in bits
   * - ``DEPTH``
     - 8
     - Capacity in words, any value of 1 or more
   * - ``USE_RAM``
     - ``WIDTH * DEPTH > 1024``
     - Keeps the words in ``dvr_ram_2p`` instead of flops

.. list-table:: Ports
   :header-rows: 1
   :widths: 20 10 70

   * - Port
     - Dir
     - Description
   * - ``in_valid``, ``in_ready``, ``in_data``
     - in, out, in
     - Write side. ``in_ready`` is ``!full``.
   * - ``out_valid``, ``out_ready``, ``out_data``
     - out, in, out
     - Read side
   * - ``flush``
     - in
     - Empties the FIFO
   * - ``full``, ``empty``, ``count``
     - out
     - Occupancy, ``count`` has ``$clog2(DEPTH + 1)`` bits

The FIFO holds exactly ``DEPTH`` words. A word pushed into an empty FIFO is on ``out_data`` in
the next cycle, and ``out_valid`` is high in every cycle in which ``count`` is not zero, so a
FIFO that is written and read every cycle passes one word per cycle. ``count``, ``full`` and
``empty`` change in the cycle after the handshakes that change them. While the FIFO is full
``in_ready`` stays low, even in a cycle in which a word is popped.

``flush`` empties the FIFO in one cycle, and ``empty`` is high in the next cycle. A word
taken on the read side in the flush cycle counts as delivered. A word offered on the write
side in the flush cycle is dropped even though ``in_ready`` is high.

``dv/chk/dvr_fifo_chk.sv`` binds to every FIFO instance of a build that compiles it. It
keeps its own occupancy count and checks ``count``, ``full`` and ``empty`` against it, that
no word is accepted while full and none is offered while empty, that ``out_data`` holds
while it waits for ``out_ready``, and that a flush empties the FIFO.

Tag queue
---------

``dvr_tag_queue`` is a small flop queue of tagged entries for units that must forget a
flushed packet without losing the order of the others. A flush marks every queued entry of
``flush_tag`` dead, and an entry pushed in the cycle of a flush of its own tag is dead from
the start. Dead entries keep their place. The user pops a dead head without using it, so the
entries of other tags behind it come out in order. The tracker's symbol queue and the
detector reader's slot and strobe queues are tag queues.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 20 25 55

   * - Parameter
     - Default
     - Meaning
   * - ``WIDTH``
     - 16
     - Entry width in bits, without the tag
   * - ``DEPTH``
     - 8
     - Capacity in entries, a power of two

.. list-table:: Ports
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Description
   * - ``push``, ``push_tag``, ``push_data``
     - in
     - Appends an entry. The user must not push into a full queue
   * - ``pop``
     - in
     - Removes the head. The user must not pop an empty queue
   * - ``flush_valid``, ``flush_tag``
     - in
     - Marks every entry of the tag dead, including one pushed in the same cycle
   * - ``empty``, ``full``
     - out
     - Occupancy flags
   * - ``head_tag``, ``head_data``, ``head_dead``
     - out
     - The oldest entry, valid while ``empty`` is low

Push and pop can happen in the same cycle, and a pushed entry is at the head one cycle later
if the queue was empty. Only the pointers and dead flags are reset. The checker
``dv/chk/dvr_tag_queue_chk.sv`` asserts the flags against an occupancy count, no push when
full and no pop when empty, that a flush kills exactly the held entries of its tag and that a
dead entry stays dead. The ``common_tag_queue`` bench drives random pushes, pops and flushes
at rates that change every 500 cycles against a scoreboard, with depths 2, 8 and 16.

Complex multiplier
------------------

``dvr_cmult`` computes ``a * b``, or ``a * conj(b)`` when ``in_conj`` is high, with four real
multipliers. The products are registered, then summed together with the rounding constant,
and then shifted and saturated.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 20 15 65

   * - Parameter
     - Default
     - Meaning
   * - ``A_W``, ``B_W``
     - 16
     - Widths of the signed parts of ``a`` and ``b``
   * - ``OUT_W``
     - 16
     - Width of the signed output parts
   * - ``SHIFT``
     - 15
     - Right shift applied to the full-precision sum
   * - ``USER_W``
     - 1
     - Width of ``in_user`` and ``out_user``

.. list-table:: Ports
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Description
   * - ``in_valid``, ``in_conj``, ``in_user``
     - in
     - Input strobe, conjugate ``b``, side data
   * - ``in_a_re``, ``in_a_im``, ``in_b_re``, ``in_b_im``
     - in
     - Signed operands
   * - ``out_valid``, ``out_re``, ``out_im``, ``out_user``
     - out
     - Result, 4 cycles after the input

With ``s = -1`` for ``a * b`` and ``s = +1`` for ``a * conj(b)``, and ``>>`` an arithmetic
shift right, the outputs are exactly

``out_re = sat((a_re * b_re + s * a_im * b_im + 2^(SHIFT-1)) >> SHIFT)``

``out_im = sat((a_im * b_re - s * a_re * b_im + 2^(SHIFT-1)) >> SHIFT)``

where ``sat`` clamps to the signed ``OUT_W``-bit range and the rounding term is left out when
``SHIFT`` is 0. This is rounding half up, towards plus infinity. With the defaults both
operands are Q1.15 and so is the result, and ``(-1) * (-1)`` saturates to 32767.

CORDIC
------

``dvr_cordic`` works in two modes, chosen per sample by ``in_vector``. Vectoring mode returns
the magnitude and angle of ``(x, y)``. Rotation mode turns ``(x, y)`` by ``in_phase``. A first
stage rotates the input by half a turn when that brings it within 90 degrees of the x axis
(vectoring) or brings the angle within a quarter turn (rotation). ``ITER`` micro-rotations
follow, one per stage, and a constant multiply by 1/K = 0.6072529 removes the CORDIC gain.
The micro-rotation angles are atan(2^-i) at 2^24 per turn, rounded half up and then rounded
half up again to the angle accumulator, and 1/K is held as the 16-bit fraction 39797 / 2^16.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 20 15 65

   * - Parameter
     - Default
     - Meaning
   * - ``DATA_W``
     - 16
     - Width of the signed inputs ``in_x`` and ``in_y``
   * - ``ITER``
     - 18
     - Number of micro-rotations, 12 to 24
   * - ``USER_W``
     - 1
     - Width of ``in_user`` and ``out_user``

.. list-table:: Ports
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Description
   * - ``in_valid``, ``in_vector``, ``in_user``
     - in
     - Input strobe, mode (1 for vectoring), side data
   * - ``in_x``, ``in_y``
     - in
     - Signed ``DATA_W``-bit vector
   * - ``in_phase``
     - in
     - Rotation angle, ``PHASE_W`` bits
   * - ``out_valid``, ``out_vector``, ``out_user``
     - out
     - Output strobe and the mode and side data of the input
   * - ``out_x``, ``out_y``
     - out
     - Signed, ``DATA_W + 1`` bits
   * - ``out_phase``
     - out
     - Angle, ``PHASE_W`` bits

Angles use ``PHASE_W = 16`` bits with 2^16 for a full turn, so 0x4000 is +90 degrees and
0xC000 is -90 degrees. The outputs are one bit wider than the inputs, because the magnitude
of a full-scale input can reach 46,341, and they never saturate. The latency is
``ITER + 4`` cycles, which is 22 with the defaults.

.. list-table:: Results
   :header-rows: 1
   :widths: 20 40 40

   * - Output
     - Vectoring
     - Rotation
   * - ``out_x``
     - ``sqrt(x^2 + y^2)``
     - ``x cos(p) - y sin(p)``
   * - ``out_y``
     - Residual, close to 0
     - ``x sin(p) + y cos(p)``
   * - ``out_phase``
     - ``atan2(y, x)``
     - Residual angle, close to 0

Outputs are rounded half up from internal values with 5 extra fraction bits in ``x`` and
``y`` and 6 in the angle. With the defaults, ``out_x`` and ``out_y`` are within 1.0 LSB of
the exact values in both modes, and the angle is within ``1 + 2608 / |v|`` LSB, where ``|v|``
is the input magnitude in input LSBs. The second term grows for short vectors, because their
angle is only as good as their x and y. The angle of (0, 0) is undefined. The
testbench measured at most 0.88 LSB on ``out_x`` and ``out_y`` and 0.63 LSB on the angle for
magnitudes above 16,384.

Reciprocal and reciprocal square root
-------------------------------------

``dvr_recip`` returns ``1/X`` and ``dvr_rsqrt`` returns ``1/sqrt(X)`` for an unsigned input
``X = in_data * 2^-IN_FRAC``. The result is a mantissa and an exponent, so the caller can
scale it to its own format with a shift. Neither block divides. We find the leading one,
shift it to the top to get a mantissa ``f`` in [1, 2) of 18 bits, and look up an 11-bit seed
in a 256-entry ROM. One Newton-Raphson step then refines the seed, ``y = y0 (2 - f y0)`` for
the reciprocal and ``y = y0 (3 - g y0^2) / 2`` for the square root. In the square root, ``g``
is ``f`` or ``2f`` so that the remaining power of two is even, and the top ROM address bit
picks between the two halves of the table. ``rtl/gen_recip_rom.py`` writes both ROMs
(``dvr_recip_rom.sv`` and ``dvr_rsqrt_rom.sv``), and each seed is the value at the middle of
its interval.

.. list-table:: Parameters
   :header-rows: 1
   :widths: 20 15 65

   * - Parameter
     - Default
     - Meaning
   * - ``IN_W``
     - 16
     - Input width
   * - ``IN_FRAC``
     - 0
     - Fraction bits of the input
   * - ``MANT_W``
     - 16
     - Output mantissa width, at most 16
   * - ``EXPONENT_W``
     - 8
     - Output exponent width
   * - ``USER_W``
     - 1
     - Width of ``in_user`` and ``out_user``

.. list-table:: Ports
   :header-rows: 1
   :widths: 30 10 60

   * - Port
     - Dir
     - Description
   * - ``in_valid``, ``in_data``, ``in_user``
     - in
     - Input strobe, unsigned input, side data
   * - ``out_valid``, ``out_user``
     - out
     - Output strobe and side data
   * - ``out_mant``
     - out
     - Unsigned mantissa in [1, 2) with ``MANT_W - 1`` fraction bits, so its top bit is set
   * - ``out_exp``
     - out
     - Signed exponent
   * - ``out_zero``
     - out
     - The input was zero

The result is ``out_mant * 2^(out_exp - MANT_W + 1)``. For example, ``dvr_recip`` with the
defaults turns 3 into ``out_mant = 43691`` (1.33334) and ``out_exp = -2``, and ``dvr_rsqrt``
turns 2 into ``out_mant = 46341`` (1.41422) and ``out_exp = -1``. A zero input raises
``out_zero`` and gives an all-ones mantissa with the largest positive exponent.

The mantissa is rounded half up, and a result that rounds up to 2.0 is returned as 1.0 with
the exponent raised by one. The error is at most 1 unit in the last place of the exact
result, that is ``2^(e - MANT_W + 1)`` for an exact result in ``[2^e, 2^(e+1))``. Over every
16-bit input the testbench measured at most 0.76 of that unit for the reciprocal and 0.92 for
the square root. An input with more than 18 significant bits is truncated to 18 bits after
normalization, which adds at most 2^-17 of relative error.

.. list-table:: Latency
   :header-rows: 1
   :widths: 30 20

   * - Block
     - Cycles
   * - ``dvr_recip``
     - 7
   * - ``dvr_rsqrt``
     - 9

Tests
-----

Each block has a testbench in ``dv/tb`` that ends with ``TEST PASSED``. Expected values of
the arithmetic blocks come from NumPy in the bench's ``gen.py``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bench
     - Checks
   * - ``common_ram``
     - Random reads and writes on both wrappers against a shadow array, in phases with 4,
       32 and all addresses so that reads and writes of one address often meet, with and
       without ``OUT_REG``, including the hold of the read data between reads and across
       resets, with reads issued in reset and in the first cycle after it
   * - ``common_fifo``
     - Random push and pop with stalls in fill, drain and streaming phases, random flushes,
       a scoreboard of the data order, ``count``, ``full``, ``empty`` and ``out_valid`` every
       cycle, flop and RAM storage, with the checker bound
   * - ``common_tag_queue``
     - Random pushes, pops and flushes against a scoreboard at depths 2, 8 and 16, with the
       checker bound
   * - ``common_cmult``
     - All corner combinations of -2^(w-1), -2^(w-1)+1, -1, 0, 1 and 2^(w-1)-1 in both
       modes, and 20,000 random inputs, bit-exact, in five width and shift settings
   * - ``common_cordic``
     - Random vectors at many magnitudes and random angles in both modes, axes, extremes and
       quadrant edges, against the bounds above and bit-exact against an integer model of the
       rules in this section
   * - ``common_recip``
     - Both blocks on every input of the 10-bit and 16-bit settings, and on powers of two,
       their neighbours, the smallest and largest input and 40,000 log-uniform inputs of the
       24-bit and 32-bit settings, against the 1-ulp bound
