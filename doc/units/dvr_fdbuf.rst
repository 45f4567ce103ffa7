dvr_fdbuf
=========

``dvr_fdbuf`` holds FFT output until the chest, the tracker and the detector are done with
it. It has eight slots, and a slot holds one symbol as 64 bins for every chain. Each chain has
its own ``dvr_ram_2p`` of 512 words of 32 bits (``bin_t``), addressed by slot and natural bin
number, with ``OUT_REG`` set, which is one 2P 512x32 macro in synthesis. The unit takes
``NUM_CHAINS / 2`` FFT pipelines and serves three read ports.

Writing
-------

The FFT delivers bins in bit-reversed order, and we write each one at its natural bin number
from ``spectrum.index``, so readers always address natural bins. Chain ``c`` must come from
pipeline ``c / 2``, which is how the receiver wires the FFTs. ``spectrum.ready`` is tied high.

A symbol is identified by the tag, kind and index of its burst tag. When the first bin of a
burst arrives, we look for a slot that is filling with the same symbol. If there is one, the
burst joins it, otherwise the lowest free slot is taken. When both pipelines start a new
symbol in the same cycle, they share one slot if the symbol is the same and take two slots
otherwise. The slot records the tag, kind, index, slip count and exponent of the first burst
it sees. A slot is complete once every chain enabled in ``chain_mask`` has written its last
bin, and it is then held by its readers.

The window unit sends a burst for every chain of the build, and those of chains disabled in
``chain_mask`` carry zeros. Such a burst is dropped whole at its first bin. It takes no slot,
writes nothing and raises no overrun. It has to be kept out, because it may arrive after the
enabled chains have completed the symbol's slot. It would then take a second slot for the
same symbol, and that slot would never complete. With chain 0 alone enabled, one slot was
lost on every symbol in this way, and the packet closed with cause 8 after its second data
symbol.

If no slot is free when the first bin of a burst arrives, the burst is dropped and one
``overrun`` event is raised for it, one cycle later, with the burst's tag. Packet control
closes the packet with cause 8 and flushes its tag. Other chains of the same symbol that had
already taken a slot stay in it until that flush.

Slot ownership
--------------

The kind of a symbol decides which readers must release it. A slot returns to the free pool
once all of them have done so, or when its tag is flushed.

=============  ======================  =================================================
Kind           Readers that release    Released by
=============  ======================  =================================================
T1, T2         chest                   the last read of the legacy estimate pass
Header, data   tracker and detector    the tracker after the pilots, the detector after
                                       the last data subcarrier
Training       chest                   the last read of the estimate pass
=============  ======================  =================================================

A reader releases a slot by setting ``req_release`` on its last read of that slot. The
release takes effect in the cycle of the handshake. Because the read has already been issued
to the RAM, a new symbol written to the slot from the next cycle on cannot change the word
being returned. A reader may only read and release slots that are complete and that it
owns, and after a flush it must not release the flushed tag's slots, because the slot may
already belong to a new symbol.

``pkt.flush_valid`` frees every slot of ``pkt.flush_tag`` in the next cycle, whether it is
filling or held. A burst of that tag that is on its way, including one whose first bin
arrives in the flush cycle, is dropped to its end. A slot of the tag that would complete in
the flush cycle neither completes nor is announced. A completion announced before the flush
can still be shown on ``done`` in the flush cycle, because ``done`` holds the lowest pending
announcement, so every reader must ignore an announcement of a tag flushed in the same cycle.

Slot information
----------------

Readers learn about complete slots in two ways. The ``done`` event stream reports every
completion once, lowest slot first if several are waiting, and ``slot_full`` and
``slot_desc`` show the table at any time. Both use the same 28-bit descriptor.

==========  ==========  ==============================================
Bits        Field       Meaning
==========  ==========  ==============================================
3:0         exponent    FFT block exponent of the symbol
11:4        slips       slip count, signed
22:12       index       symbol index from the burst tag
25:23       kind        ``sym_kind_e``
27:26       tag         packet tag
30:28       slot        slot number, on ``done.data`` only
==========  ==========  ==============================================

``done.tag`` repeats the tag, and ``done.data`` is the slot above the descriptor. On
``overrun.data`` bits 10:0 are the index and bits 13:11 the kind of the dropped burst.

Reading
-------

There is one RAM read per cycle, and it returns the requested bin of every chain. The three
ports (chest, tracker, detector) are served round robin, starting after the port granted
last. ``req_ready`` is combinational from the three ``req_valid`` inputs and the chest's
``req_priority``. Data returns on ``rsp_valid`` exactly two cycles after the handshake, in
request order, and the bins of disabled chains read as zero. A port that raises
``req_valid`` holds it, with its slot, bin and release, until it is granted.

The chest sets ``req_priority`` on its port with a read that must be granted in the cycle it
is raised, which is the last read of a smoothing step whose rotator plan would not fit a cycle
later (see ``dvr_chest``). The member belongs to the ``priority_reader`` and
``priority_buffer`` modports of ``dvr_fdrd_if``, which only the chest's port uses. The tracker
and the detector connect through ``reader`` and ``buffer``, which leave it out. Such a read is granted at once, whatever the round robin would pick. It counts
as the chest's turn taken early. Unless the chest was next in turn anyway, the pointer stays
where it is, and while another port asks, the round robin passes over the chest until it has
come round past the chest's place. The chest may ask for priority at most once between two of
its reads granted in turn. It keeps to that, because only the last read of a step with at
least two reads asks.

Without priority reads, round robin bounds the wait of a port that holds ``req_valid`` to two
cycles. With them, the tracker and the detector wait at most three cycles and the chest's reads
in turn at most four. For example, after a grant to the tracker, a detector read, a chest read
in turn and a priority read of the chest can all come before the tracker's next grant. The
tracker and the detector thus get at least one read in four cycles however busy the others
are. In the worst symbol (four streams, short guard, 216 cycles) the detector needs 48 reads
and the tracker 4, which take at most 192 and 16 cycles even at a quarter of the read rate.
The chest reads 104 bins per pass on T1 and T2 and 52 x N_LTF on the training, and apart from
its priority reads it only uses the cycles the others leave.

Ports
-----

=====================  ===========================  =========================================
Port                   Type                         Meaning
=====================  ===========================  =========================================
``clk``, ``rst_n``     in                           clock, synchronous active-low reset
``chain_mask``         in, ``NUM_CHAINS`` bits      enabled chains from the snapshot
``spectrum``           ``dvr_bin_if.dst`` array     one per FFT pipeline
``chest_rd``           ``dvr_fdrd_if``              chest read port, with ``req_priority``
                       ``.priority_buffer``         (the read must be granted now)
``track_rd``           ``dvr_fdrd_if.buffer``       tracker read port
``det_rd``             ``dvr_fdrd_if.buffer``       detector read port
``pkt``                ``dvr_pkt_if.unit``          flushes
``done``               ``dvr_event_if.src``         slot completions
``overrun``            ``dvr_event_if.src``         burst dropped for lack of a slot
``slot_full``          out, 8 bits                  slot held by its readers
``slot_desc``          out, 8 x 28 bits             descriptor of each slot
``free_count``         out, 4 bits                  free slots
``slot_available``     out                          at least one slot is free
=====================  ===========================  =========================================

The window unit should start a symbol only while ``slot_available`` is high. In the worst
case of the budgets the buffer holds 6 slots.

Verification
------------

``dv/chk/dvr_fdbuf_chk.sv`` is bound to the unit. It checks that every slot is in exactly
one state and that ``free_count`` counts the free ones, that bins are only written into a
slot that is filling or being taken, that two pipelines never take the same slot, that an
overrun only happens with no slot to spare, that a held slot stays held until its last owner
releases it or its tag is flushed, that every read and release comes from an owner of a held
slot, that at most one port is granted, that data returns two cycles after the grant, that a
priority read is granted at once, that the chest asks for priority at most once between two of
its reads granted in turn, and that no port waits longer than the bounds above (three cycles,
four for the chest).

The checker also asserts that a burst of a disabled chain never writes, takes a slot or
raises an overrun.

The testbench in ``dv/tb/fdbuf`` plays symbols from ``gen.py`` (random bins, packets of
T1, T2, header, training and data symbols over four tags) into the FFT ports in bit-reversed
order with random gaps, while three reader models read random subsets of bins of the slots
they own, in random slot order, and release them. Every response is compared with the bin
written at that natural index (zero for a disabled chain), every complete symbol must be
reported once with its descriptor and read by all its owners, and all slots must be free at
the end. The flush cases flush a tag at a random point of a marked symbol. The overrun cases
hold the readers until eight slots are held, send one more symbol and expect one overrun
event per burst of an enabled chain with its tag, kind and index, and no change to the
slots. With ``+all_bursts`` the disabled chains send their bursts too, with random bins, as
the window unit does. The ``*_mask_*`` cases and ``flush_mask`` and ``overrun_mask`` run that
way, and all five failed before disabled bursts were dropped (assertion ``a_write_not_held``,
an overrun with slots to spare, or slots lost). In the ``priority`` cases the chest reader
asks for priority on 30 % of its reads, at most once between two reads granted in turn. The
bench fails a priority read that is not granted in the cycle it is raised, and fails the case
if no priority read met a request of another reader.

The proof in ``dv/formal`` lets disabled chains send bursts as well.

Every process of the bench that draws random numbers (the two pipeline drivers, the three
readers and the flush driver) has its own ``dvr_random`` stream. A stream depends only on the
seed and on its own draws, so the order in which the simulator runs the processes never
changes what they draw, and a failing case replays from its seed. The seed is ``+seed`` if
given, which ``gen.py`` takes as well, or else the simulator's ``+verilator+seed``, and the
bench prints it on its first line. ``run_tests.py --seed`` therefore changes the readers'
and drivers' choices over the same stimulus file.

Results of ``python3 dv/run_tests.py fdbuf`` at seed 1:

==================  ==========  ===========  =======  ========  ========  ===========  ===========
Case                Chains      Symbols      Bins     Flushes   Overruns  Peak held    Longest
                                             checked                      slots        wait
==================  ==========  ===========  =======  ========  ========  ===========  ===========
traffic_large       4           522          48272    0         0         8            2
traffic_mask        3 of 4      505          46009    0         0         8            2
traffic_small       2           503          46136    0         0         8            2
flush_large         4           288          18228    8         0         8            2
flush_small         2           299          22190    8         0         8            2
overrun_large       4           21           2128     0         4         8            2
overrun_small       2           21           2159     0         2         8            2
traffic_mask_one    1 of 4      467          42318    0         0         8            2
traffic_mask_pair   2 of 4      550          51023    0         0         8            2
traffic_mask_small  1 of 2      495          45470    0         0         8            2
flush_mask          1 of 4      291          19090    8         0         8            2
overrun_mask        1 of 4      21           2128     0         1         8            2
late_flush_large    4           288          19163    8         0         8            2
late_flush_small    2           299          21833    8         0         7            2
priority_large      4           522          48152    0         0         8            4, 3
priority_small      2           503          45535    0         0         8            4, 3
==================  ==========  ===========  =======  ========  ========  ===========  ===========

The longest wait is in cycles from ``req_valid`` to the grant, over all three ports. In the
``priority`` cases it is given for the chest's reads in turn and then for the tracker and the
detector, and the chest's priority reads waited 0 cycles. Of their 2,401 and 2,440 priority
reads, 828 and 813 met a request of another reader.
