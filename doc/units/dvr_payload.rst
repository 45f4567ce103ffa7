dvr_payload
===========

``dvr_payload`` rebuilds the payload from the decoded bits of all streams. It undoes the
stream parser, drops the pad and tail bits, descrambles, checks the CRC-32 and packs the
bytes into 32-bit words for the output buffer. At the end of a packet it reports the byte
count and the CRC result.

Because merged bit i comes from stream i mod N_ss, bit j of every stream holds merged bits
j N_ss to j N_ss + N_ss - 1. The unit therefore takes one bit from each of the packet's N_ss
streams in the same cycle, a column, and handles up to four merged bits per cycle. This keeps
pace with four decoders that each deliver one bit per cycle.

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
   * - ``bits_in[NUM_STREAMS]``
     - in
     - ``dvr_bits_if.dst`` per stream: decoded data bits with the tag, N_SYM x N_DBPS bits
       per stream and packet including the 6 tail bits, ``last`` on the final one
   * - ``pkt``
     - in
     - ``dvr_pkt_if.unit``: per-packet parameters by tag and flushes
   * - ``words``
     - out
     - ``dvr_word_if.src``: payload words, byte 0 in [7:0], ``keep`` on the last word of a
       packet, ``last`` on that word, and the tag
   * - ``done``
     - out
     - ``dvr_event_if.src`` with the default ``DATA_W`` of 32: one-cycle event after the last
       word of a packet is accepted

The ``done`` event carries:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bits
     - Value
   * - [12:0]
     - Bytes delivered in the packet's words (equal to LENGTH for a packet that ran to its end)
   * - [13]
     - CRC-32 result, 1 when the last four bytes are the CRC-32 of the bytes before them
   * - [31:14]
     - 0

Parameters
----------

Packet control broadcasts the header's values with the tag once the header is good. The unit
keeps a table of four entries, one per tag, and uses these fields of ``pkt_param_t``:
``length``, ``mcs``, ``nss_m1``, ``seed`` and ``num_sym``. The parameters of a packet must
arrive before its first data bit, and LENGTH must be at least 5. An entry is valid from its
broadcast until its packet's final column is taken or its tag is flushed. A broadcast in the
same cycle as a flush of the same tag wins, because it belongs to the next packet with that
tag.

Operation
---------

The unit is idle until stream 0 presents a bit whose tag has a valid entry. It then copies
that entry and, from the next cycle, takes a column whenever streams 0 to N_ss - 1 all present
a bit of the packet's tag and the column stage can move. Streams at or above N_ss are not read
during the packet. A packet ends with the column that is bit N_SYM x N_DBPS - 1 of every
stream, counted with a symbol counter and a bit-in-symbol counter. Its table entry is then
cleared and the unit looks for the next packet in the following cycle.

The first 8 LENGTH merged bits are payload. The count of payload bits left decides how many
bits of each column are used (N_ss, or fewer in the column that ends the payload). The
remaining bits, which are the scrambled pad and each stream's 6 tail bits, are taken at the
same rate and dropped.

The pack stage works on the used bits of one column per cycle, lowest stream first:

1. The scrambler runs one step per bit from the packet's SEED (x^7 + x^4 + 1, state x7..x1 =
   SEED[6:0]), and the bit is XORed with its output.
2. The CRC-32 register (reflected polynomial 0xEDB88320, initial value 0xFFFFFFFF) takes
   the descrambled bit.
3. The bit is written into a 36-bit accumulator at the next free position.

When the accumulator holds 32 bits, or the column ends the payload, the low 32 bits leave as
one word and the rest moves down. Because 8 LENGTH is a multiple of 8 and a column adds at
most 4 bits, the last word never spills over. Its ``keep`` is 0001, 0011, 0111 or 1111 for 1
to 4 bytes, and every other word has 1111.

We run the CRC over all 8 LENGTH bits, the received CRC included, instead of stopping 32 bits
early and comparing. For a correct packet the register then ends at the fixed residue
0xDEBB20E3, and any other value is a CRC error. This gives the same result without a second
counter or a word compare.

Rate and backpressure
---------------------

The unit takes one column per cycle when every used stream presents a bit and the word output
is free or moving. A word leaves at most every 8 cycles, so the word output only slows the
streams while the host side holds ``words.ready`` low. Both stages stall when a word is
waiting and not accepted. ``bits_in[s].ready`` depends on the valid bits of the other streams,
because a column is taken from all of them at once. The latency from the column that holds the
last payload bit to ``words.valid`` is 2 cycles, and ``done`` follows the acceptance of that
word by one cycle.

Flush and stray bits
--------------------

A flush of the tag in progress stops the packet at once. The column in the pack stage is
discarded, the partly filled word is lost and no ``done`` event is raised. A word already
presented on ``words`` stays until it is accepted, so a flushed packet can end with a few
complete words and no ``last``. A flush of any tag also clears that tag's table entry.

A bit whose tag has no valid entry is consumed and dropped, on any stream and at any time.
This removes bits of a flushed packet that were already on their way from the decoders, and
any bits left over after a packet's final column.

Special cases
-------------

A flush that comes after the word with ``last`` has been loaded does not stop that word or its
``done`` event. A bit on a stream at or above N_ss whose tag has a valid entry waits until the
current packet ends. Reset clears the table, the packet in progress, the column stage, the
word register and the ``done`` event, and every ``bits_in[s].ready`` is low while ``rst_n`` is
low.

Verification
------------

The testbench (``dv/tb/payload``) takes packets from ``phy.payload_stream_bits`` and feeds each
stream from its own driver with random gaps, while the host side drops ``words.ready`` at
random. It compares every byte, ``keep``, ``last`` and the tag of each word with the payload,
and the ``done`` byte count and CRC result with ``phy.check_crc32``. The packets cover 1 to 4
streams at MCS 0, 1, 3, 5, 6 and 7 with LENGTH 5 and random small lengths, further lengths
around word boundaries, three packets of 4,095 bytes, two packets with a corrupted byte, and
two flushes in mid-packet each followed by a clean packet, and a reset in mid-packet after
which stray bits and the next packet are offered at once. A quarter of the packets are
followed by stray bits of their tag, and every flushed packet is. The parameters of a packet
are broadcast while the previous one still drains. The cases ``large`` and ``small`` run with
``NUM_STREAMS`` = 4 and 2, and ``fast`` runs the large set with no gaps and the host always
ready. ``dvr_payload_chk`` checks the word handshake and ``keep``, that ``done`` follows the
last word, that ``last`` on stream 0 marks the final column, that the last word never spills
over, and that a column is taken on every cycle in which all used streams and the output can
move.
