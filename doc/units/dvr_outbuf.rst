dvr_outbuf
==========

``dvr_outbuf`` holds the payload and status records of finished packets until the host takes
them, and drives the AXI4-Stream output. Everything goes into one ring of 2,048 beats in the
order the host will see it, so the read side is a plain FIFO reader with no framing logic of
its own. Only the packet at the head of detection order may write into the ring. Its payload
words go in as they arrive, and its record follows them. The next packet's payload then goes
in, and so on.

Packet control tells the unit about every detection with a reservation, which books 8 words
for that packet's record and appends the tag to the unit's detection-order queue. Records can
close in any order, so they are first kept in a staging store with one entry per tag and are
copied into the ring only when their packet reaches the head.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Description
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``reserve_valid``, ``reserve_tag``
     - in
     - Detection taken with this tag. One cycle per detection.
   * - ``space_ok``
     - out
     - Registered. High while at least 8 unreserved words are free, so one more detection
       may be taken.
   * - ``words``
     - in
     - ``dvr_word_if.dst`` from ``dvr_payload``: payload words with ``keep`` and the tag.
       ``last`` is not used.
   * - ``record_valid``, ``record_tag``, ``record``
     - in
     - Closed record (``record_t``) of the packet with that tag. One cycle per record.
   * - ``written``
     - out
     - ``dvr_event_if.src``: one-cycle event after a record has entered the ring, with its tag
       and the final word 0 (cause, CRC flags and ``TRUNCATED``) as data
   * - ``out_words``
     - out
     - 12 bits, registered. Words written to the ring and not yet taken by the host
       (``STATUS.OUT_WORDS``), 0 to 2,048.
   * - ``m_axis_tvalid``, ``m_axis_tdata``, ``m_axis_tkeep``, ``m_axis_tuser``,
       ``m_axis_tlast``
     - out
     - AXI4-Stream beat, all driven straight from registers, 0 in reset
   * - ``m_axis_tready``
     - in
     - Host ready

Detection order and reservations
--------------------------------

A reservation pushes the tag onto a four-entry order queue and marks the tag in flight. The
head of that queue is the only packet whose payload and record may enter the ring. A tag
leaves the queue, and stops being in flight, in the cycle its eighth record word is written.
The ``written`` event follows one cycle later, and packet control frees the table entry on
it, so a tag is never reserved again while the unit still knows it.

Packet control must reserve only while ``space_ok`` is high, with a tag that is not in
flight, and at most four tags may be in flight. The bound checker asserts all three.

Payload input
-------------

``words.ready`` is decided per word from its tag:

.. list-table::
   :header-rows: 1
   :widths: 40 15 45

   * - Word tag
     - ready
     - Word
   * - the head's, no record being copied
     - 1
     - written, or dropped when truncating
   * - the head's, record being copied
     - 0
     - waits for the 8-cycle copy, then is dropped as a leftover
   * - in flight but behind the head
     - 0
     - waits until it is the head
   * - not in flight
     - 1
     - dropped

A word waiting behind the head stalls ``dvr_payload`` and the decoders behind it. That only
happens while the head's record has not arrived yet, and packet control sends it within a few
cycles of the head's last word or flush. A tag that is not in flight can only belong to words
left over from a flushed packet, so they are taken and thrown away. This also holds for a
word whose tag is reserved in the same cycle, because the reservation only counts from the
next cycle. ``words.ready`` is low while ``rst_n`` is low, and it depends combinationally on
``words.tag``.

Space rule
----------

The unit keeps a count of free words, which starts at 2,048. It goes down by 8 for each
reservation and by 1 for each payload word written, and up by 1 for each beat the host takes.
Record words do not change it, because they were paid for at the reservation. The rule for
payload is:

- a payload word of the head is written if at least 9 words are free at the start of its
  cycle, so that 8 remain for the next detection's record after it;
- otherwise the word is dropped, and every later word of the same packet is dropped as well,
  even if the host frees space in the meantime.

A reservation in the same cycle as the word is counted after it, so the two together can
bring the free count down to 0. ``space_ok`` is the registered result of ``free >= 8``.

Truncation and the record fields
--------------------------------

The unit owns two record fields and overwrites whatever packet control put there. ``TRUNCATED``
(word 0 bit 23) is set when any word of the packet was dropped for lack of space, and
``BYTES`` (word 3 bits 12:0) counts the bytes of the words actually written, using ``keep``.
For a packet that decoded completely and fit, ``BYTES`` is LENGTH. A truncated packet keeps a
whole number of words, because only the last word of a packet can be partial. Packets with
no payload (causes 1 to 3) report 0. The next packet starts with a clear flag and count.

For example, with the host stalled and three 4,095-byte packets reserved before any payload
arrives, the free count is 2,024 after the reservations. The first packet writes its 1,024
words and leaves 1,000. The second writes 992 words until 8 are left, so its record says
``TRUNCATED`` with 3,968 bytes, and its last 32 words are dropped.

Records
-------

A record is written into the staging entry of its tag when it arrives. Once the head's entry
is full and no record is being copied, the copy starts. The entry is read in that cycle and
its eight words are written into the ring in the next 8 cycles with ``tuser`` set and ``tlast``
on word 7. A head word offered in the start cycle is still accepted, so it lands ahead of the
record.

A record that closes early, such as an acquisition timeout behind a packet that is still
decoding, simply waits in its entry, and it is copied as soon as the records ahead of it are
in the ring. Four entries are enough because there are at most four tags in flight. No flush
input is needed, because the ring only ever holds words that are committed to the stream.

Stream output
-------------

The ring sits in ``dvr_ram_2p`` with ``OUT_REG`` set, so a read takes 2 cycles. The
``dvr_outbuf_stream`` block reads ahead into a four-word ``dvr_fifo`` and loads the output
registers from that FIFO whenever they are empty or being taken. A read is issued when the
ring holds an unread word and fewer than 4 reads are between issue and the output register.
Three are needed to cover the read latency and the FIFO, so the stream runs at one beat per
cycle while the host is ready. The output registers follow the AXI4-Stream rules: once
``m_axis_tvalid`` is high, nothing changes until ``m_axis_tready`` is high.

Because the ring is read as soon as a word is written, payload is cut through to the host and
does not wait for its record.

Latency
-------

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - From
     - Cycles
   * - payload word taken to ``m_axis_tvalid`` (stream idle)
     - 5
   * - record arrival (head, nothing being copied) to first record word written
     - 2
   * - record arrival to ``written`` event
     - 10
   * - record arrival to next packet's first word accepted
     - 10

Memories
--------

.. list-table::
   :header-rows: 1
   :widths: 20 25 55

   * - Store
     - Size
     - Contents
   * - Ring
     - 2,048 x 38 bits
     - ``tdata``, ``tkeep``, ``tuser`` and ``tlast`` of each beat
   * - Staging
     - 4 x 256 bits
     - one ``record_t`` per tag

Both stores are ``dvr_ram_2p`` instances and have the same size in both builds. In synthesis
the ring is built from six 2P 1024x16 macros, two deep and three wide. The staging store has
1,024 bits, less than the 2,048 bits from which the wrapper can use a macro, so it stays in
flops (see Common blocks, RAM wrappers).

Reset
-----

Reset empties the order queue, the staging flags, the ring pointers, the prefetch FIFO and the
output registers, and sets the free count back to 2,048. A packet that was streaming stops
where it was. In the first cycle after reset ``m_axis_tvalid`` is low, ``space_ok`` is high,
a reservation is accepted, and a payload word is taken and dropped because no tag is in
flight yet.

Verification
------------

``dv/tb/outbuf`` drives reservations, payload and records as packet control and
``dvr_payload`` would, and runs a model of the rules above from the port activity alone. The
model predicts each beat on the stream (payload words that fit, then the record with the
unit's ``TRUNCATED`` and ``BYTES``), the ``written`` event, ``space_ok`` in every cycle and a
range for ``out_words``. A second check parses the stream back into packets and compares each
one with what was sent: sequence number and record words, payload bytes as a prefix of the
packet, ``BYTES`` equal to the bytes on the stream, and a full packet unless flagged. Packets
closed with causes 4 to 8 send only whole words, and their record arrives while the last word
is still offered. The bench also counts cycles in which the host was ready and a word written
at least 5 cycles earlier was not on the output, and fails if there is any. ``dvr_outbuf_chk``
is bound to the unit and checks the AXI4-Stream hold rule, ``tvalid`` low after a reset edge,
framing (``tkeep``, ``tuser``, ``tlast`` on record word 7, no payload inside a record or after a
partial beat), the request rules above, the free-word balance, ``space_ok`` and ``out_words``,
the space rule, the wait of a head word and that words of no packet are taken at once.

.. list-table::
   :header-rows: 1
   :widths: 12 48 40

   * - Case
     - Stimulus
     - Result
   * - ``random``
     - 150 packets of 1 to 4,095 bytes, 15 % without payload, random gaps, host ready
       between 10 % and 100 % in phases
     - passed, 25,423 beats, 7 packets truncated
   * - ``order``
     - 120 packets, every third without payload, records of payload packets delayed up to 300
       cycles
     - passed, 68 records sent ahead of an earlier record, 57 ahead of an earlier payload
   * - ``stall``
     - host stalled, three 4,095-byte packets, then the host resumes before the third payload
       and a fourth packet follows
     - passed, second packet flagged with 3,968 bytes, third and fourth complete, no bubble
       while the 2,032 held words drained
   * - ``burst``
     - 64-byte packets, one detection every 240 cycles, host held off for 120,000 cycles,
       then 60 more detections with the host ready
     - passed, 86 packets taken and 413 detections lost during the stall, buffer full with
       2,048 words, every record present, packets after the stall complete
   * - ``reset``
     - random traffic, reset while a beat and a payload word are pending, then a reservation
       and a stray word in the first cycle after reset, then 40 more packets
     - passed
