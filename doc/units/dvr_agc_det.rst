dvr_agc_det
===========

``dvr_agc_det`` watches the raw sample sets of the front end, sets the transceiver gain and
finds packets. A correlator turns every settled set into a threshold decision and the base-2
logarithms of the correlation, the summed power and each chain's power. Control logic on top
of it runs plateau qualification, the arming and re-arm rules, the gain law, RSSI, the coarse
boundary and the power monitors. Everything is pipelined at one set per three cycles, and the
unit has no divider.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 24 8 68

   * - Port
     - Dir
     - Description
   * - ``cfg``
     - in
     - Live configuration (``cfg_t``). The search uses ``enable``, ``narrow``, ``chain_mask``,
       ``det_*``, ``agc_*``, ``sat_step`` and ``preempt_margin``, and the search floor
       follows ``narrow`` and ``chain_mask``. The packet's monitors use
       ``preempt_margin``, ``loss_threshold`` and ``loss_time`` as they stood at its
       ``det_valid``, the packet's snapshot
   * - ``raw_in``
     - in
     - ``dvr_raw_if.dst``, raw sets at most one per 3 cycles, each with the front end's clip
       flag, and the level that its DC estimates have settled (see ``dvr_fe``)
   * - ``room``
     - in
     - A table entry and record space are free
   * - ``acq_timeout``
     - in
     - Strobe, the packet on air closed with cause 1
   * - ``air_done``
     - in
     - Strobe, the packet on air closed for any other cause or left the air
   * - ``air_left``
     - in
     - Strobe with ``air_done``, the packet left the air at its end
   * - ``boundary_valid``
     - in
     - Strobe from ``dvr_sync``, the fine boundary of the packet on air was found
   * - ``dc_restart``
     - in
     - Strobe from the receiver, the front end's DC estimates relearn at the end of a hold
       (and, in narrow mode, that relearn's settling hold has ended). Restarts the correlator
       unless a packet is on air
   * - ``rf_gain``
     - out
     - Gain index, a register, ``GAIN_RESET`` (64) after reset
   * - ``det_valid``, ``det_index``
     - out
     - Detection strobe and the index of the set that qualified it. The strobe is gated
       with the search state, see Detection in flight
   * - ``det_preempt``
     - out
     - With ``det_valid``, the detection preempts the packet on air
   * - ``det_gain``, ``det_rssi``
     - out
     - With ``det_valid``, the gain set for the packet and the RSSI of chains 0 to 3
   * - ``coarse_valid``, ``coarse_index``
     - out
     - Coarse boundary strobe and the estimated index of the first set after the short
       training
   * - ``coarse_corr_re``, ``coarse_corr_im``
     - out
     - With ``coarse_valid``, the coarse CFO correlation (32-bit signed)
   * - ``early_corr_re``, ``early_corr_im``
     - out
     - The coarse CFO correlation as it stands in every cycle, the sum that ``coarse_corr``
       would take at a falling edge now, for the early NCO estimates of ``dvr_sync``
   * - ``lost_det``, ``long_plateau``, ``signal_loss``
     - out
     - Event strobes for ``CNT_LOST_DET``, ``CNT_LONG_PLATEAU`` and cause 5
   * - ``loss_pending``
     - out
     - The loss monitor is counting a run of power below the loss level, which holds the
       tracker's record figures
   * - ``tail_active``
     - out
     - A packet closed by ``acq_timeout`` or early by ``air_done``, a lost packet, or one
       on air when the search started, may still be on air (register), see Packet tail
   * - ``air_quiet``
     - out
     - The air under the packet on air or the tail of a detected or lost one is more than
       12 dB below the packet's locked level (register), see Quiet air

Set indices count every set that arrives while ``CTRL.ENABLE`` is set, from 0, and wrap at
2^32. ``dvr_sync`` counts the derotated sets the same way, so an index means the same set in
both units.

Correlator
----------

For every settled set n the correlator forms the delay-16 product
p(n) = sum over enabled chains of r(n) conj(r(n - 16)) and the chain powers |r(n)|^2. It keeps
32-set moving sums C(n) of p and P_c(n) of each chain's power, and E(n) is the sum of the P_c.
Products are exact (25 bits per chain) and the sums are 32 bits wide. A third moving sum of p
over 128 sets is kept for the coarse CFO, and its value from 16 sets earlier leaves with every
set, shifted right by 3.

The threshold test needs no divider. E and C are shifted right together until E fits in 16
bits (C saturates at 18 bits), and the set is above the threshold when

   Re(C')^2 + Im(C')^2 >= round(THRESHOLD x E' / 256)^2.

The logarithms use a leading-one detector and a 64-entry table of the six bits below it, so
they are in units of 1/32 with an error below 0.012 (0.04 dB). All levels below are compared
in this log domain.

After every gain change, and at ``air_done`` even when the gain stays, the correlator drops
the sets in flight, ignores the next 16 sets, and refills its sums from zero. A product counts only once both of its sets arrived after the
restart, and the power of a set counts only when its product does, so C and E always cover the
same sets. A set is ready once 8 products are in the sums, and full once 32 are. Only ready
sets take part in plateau decisions, and only full sets in the power monitors.

The restart at ``air_done`` matters when a strong packet ends. For about 16 sets after its
last sample, the products pair noise with the packet's last sets while E holds the noise
power alone, so the magnitude of C over E rises far above 1 and can stay above the
threshold for more than 32 sets (37 were seen at 40 dB). Without the restart this transient qualifies a plateau just
after detection re-arms, and the false trigger closes with cause 1. A gain change at the end
of the packet already restarts the correlator, so only a packet locked at the search gain
needs the extra restart.

The correlator also restarts when ``raw_in.dc_settled`` rises. Until then the front end's DC
estimates are still in their fast start after the enable, or after a chain was enabled, and
their residual correlates perfectly at delay 16. The search is stopped while the flag is low,
so no plateau is taken and the gain is not raised, but the correlator runs and a clipping set
still steps the gain down. The restart keeps every product of the fast start out of the sums
that the first decisions use. With the fast start of 64 sets, the first ready set comes about
104 sets (5.2 us) after the enable in normal mode (64 + 16 + 24).

A ``dc_restart`` strobe restarts the correlator as well, except while a packet is on air. The
receiver sends it when the DC estimates relearn at the end of a hold after a rewind, so that
the 16 ignored sets cover the settling hold in which the front end still subtracts the
estimate that the relearn discards, and no product of a set from before the relearn is decided
on. In narrow mode it comes again when that settling hold ends, because the half-band filter
carries the held sets about 10 raw sets further. Under a packet on air only a rise over its
locked level can be taken, which no residual gives, so the strobe leaves the falling-edge
search and the loss monitor their sums there.

Plateaus and detection
----------------------

A plateau is a run of ready sets above the threshold. It qualifies when its length reaches
``DET.PLATEAU`` (a value of 0 counts as 1). The refill after a gain change holds a plateau
instead of ending it, so a packet whose gain is changed at detection keeps one plateau. Once a
plateau has qualified, a set whose power is more than ``PKT.PREEMPT_MARGIN`` dB above the
plateau's qualifying power ends it and starts a new one at that set. When a plateau passes 160
sets, ``long_plateau`` is pulsed once. It is not pulsed again for the same plateau, even across
a gain change, until the correlation falls below the threshold or the power rises.

A qualified plateau is taken when all of these hold: ``CTRL.ENABLE`` is set, a chain is
enabled, the front end's DC estimates have settled (``raw_in.dc_settled``), no packet is on
air and detection is not waiting to re-arm. With ``room`` low it is a
lost detection instead. While a packet is on air, a qualifying plateau whose power is more than
the packet's own ``PKT.PREEMPT_MARGIN`` dB above the locked level is taken as a preempting detection
(``det_preempt``), or counted as lost without ``room``.

The unit keeps its own on-air flag from each detection until ``acq_timeout`` or
``air_done``. During that time it latches whether a ready set fell below the threshold, or a
full set rose more than the preemption margin above the locked level. On ``acq_timeout``:

* with the latch set, detection re-arms at once, and at the next ready set a plateau that has
  qualified, is still above the threshold and has not passed 160 sets is taken,
* without it, detection waits until a ready set falls below the threshold or a full set shows
  the power rise.

For example, a false trigger on noise is followed by a packet whose short training starts while
the acquisition still runs. The noise burst ends first, so the latch is set, and at the timeout
the packet's running plateau becomes the next detection. A continuous tone never falls, so it
gives one detection, one ``long_plateau`` and then nothing until it ends.

The set after the timeout is always ready when the latch is set. The latch needs a ready set,
and while a packet is on air the correlator restarts only at a detection, which clears the
latch, or at ``air_done`` or a restart of the search, which leave nothing pending. A
saturation step at that set therefore comes with the decision on the plateau and cannot drop
it.

Detection in flight
-------------------

A decision is made 2 cycles before its ``det_valid``, and packet control puts the new packet
on air at ``det_valid`` whatever else arrives in that cycle. The unit's on-air flag follows
packet control through two rules:

* A taken detection is on air from the cycle after its decision. An ``acq_timeout`` or
  ``air_done`` from the decision up to ``det_valid``, and an ``air_done`` in the cycle after
  ``det_valid``, belong to the packet that the detection replaces (packet control registers
  ``air_done``, so a close in the cycle of ``det_valid`` shows one cycle later). They leave
  the flag, the gain, the correlator, the coarse search and the tail alone.
* A restart of the search drops a detection in flight. The search stops when
  ``CTRL.ENABLE`` is cleared, no chain is enabled or ``raw_in.dc_settled`` is low, and
  restarts when ``CTRL.CHAIN_MASK`` or ``CTRL.NARROW`` changes. No decision is made in such a cycle, and ``det_valid`` and
  ``det_preempt`` are gated with the search state of their own cycle, so they are not
  registers.

The unit is then on air exactly when packet control is, apart from the 2 cycles of a detection
in flight and the cycle of ``air_done``, and a detection while packet control has a packet on
air always carries ``det_preempt``. For example, a preempting plateau qualifies one cycle
before the old packet's acquisition times out. Packet control closes the old packet with
cause 1 and takes the new one as a plain detection, and the unit stays on air for it. At the
top level the search is stopped in the cycle of the register block's restart pulse and in the
cycle after it, so packet control never takes a detection in a cycle in which it closes the
packet on air for a restart.

Gain control
------------

While a packet is not on air, every settled set with ``raw_in.clip`` set steps the gain down by
``AGC.SAT_STEP``, limited at 0. The front end raises the flag when an enabled chain had a
full-scale code (-2048 or 2047 on I or Q) as captured at 20 MS/s, before DC removal, and in
narrow mode in either of the two captured sets that complete a decimated set. Note that the
gain law below still works on the decimated power, so in narrow mode a signal whose power
lies mostly outside the narrow band can clip at a gain that the law would choose. When 160
settled sets pass after the last change, or after the end of the last packet on air, without a
plateau qualifying, a gain above ``AGC.SEARCH_GAIN`` returns to it. A gain below it is raised
by the detection law below, taken on the full set that completes the 160,

   g_new = min(clamp(g + round(-TARGET - L), 0, 127), SEARCH_GAIN),

and only when g_new is above g. The set count then starts again, whether the gain moved or
not, so the rule is applied once every 160 sets, and a set that saturates steps the gain down
instead. Because the correlator ignores the 16 sets after every change, no decision of the
unit can change the gain again within 16 sets.

A plain return to the search gain hunts on a continuous signal that clips there. In the
capture of ``top_e2e.interferer_dc_large`` it stepped the gain down and up again about every
180 sets (121 changes), and every change restarts the correlator and the DC learning. With the rise the gain settles where the signal sits at the target and goes back to
the search gain when the signal ends. The 32-set power of the strongest chain varies by about
0.8 dB on such a signal, so later checks can raise the gain by a dB or two, which still leaves
it more than 10 dB from clipping. In that capture the gain settles at 49 or 50 after a step
from 64 to 44.

At detection the gain is set so that the strongest enabled chain sits ``AGC.TARGET`` dB below
full scale:

   g_new = clamp(g + round(-TARGET - L), 0, 127),

where L is the strongest chain's 32-set power in dB relative to a full-scale complex tone,
measured at the current gain g. The 6 dB of headroom for beamformed data is part of the default
target of 20 dB. A preempting detection uses the same law, which steps down by the measured
rise when the old packet sat at the target. The gain is then locked while the packet is on air.
``air_done`` returns it to the search gain, while ``acq_timeout`` unlocks it where it is, so a
packet that arrives during the timed-out acquisition keeps a suitable gain. ``rf_gain`` follows
``AGC.SEARCH_GAIN`` while ``CTRL.ENABLE`` is 0, and a change of ``CTRL.NARROW`` or
``CTRL.CHAIN_MASK`` restarts the search at the search gain.

RSSI of chain c is round(L_c - (g - 64)), saturated to -127..127, with L_c measured like L at
the gain g in use before the detection. Absent and disabled chains report 0x80. The locked
level for the power monitors is the summed power at detection, moved by the gain step.

Coarse boundary and CFO correlation
-----------------------------------

At detection the unit stores the level |C|^2 / E^2 of the qualifying set. From then on, the
first ready set n_f whose level is below a quarter of it (the correlation average below half
its plateau value) is the falling edge, and the coarse boundary is n_f - 15. The search gives
up after 320 sets, and no boundary is given if the plateau had lasted more than 200 sets when
it fell.

The coarse CFO is the angle of the sum of the delay-16 products p(n) from the settled gain to
the falling edge, over 2 pi x 16. The same rule gives the model's coarse estimate and the CFO
of a record that carries the coarse estimate alone. The sum starts with the first product
whose two sets both came after the correlator's last restart and the 16 sets (0.8 us) of
settling that follow it. When the detection changed the gain, that is the product of set
``det_index`` + 38 (``det_index`` + 35 in narrow mode). After the restart at the end of a
packet the first set taken was set e + 19 in the top-level ``false_trigger_drain`` case, where
e is the first set after the packet, so the first product there is that of set e + 35. The sum
ends with the product of set n_f - 16, the last one before the coarse boundary, and holds at
most the last 128 products.

A detection late in the short training leaves few products of it in that span, or none. So
the unit also keeps the 128-set sum as it stood at the detection's restart (the products of
sets ``det_index`` - 124 to ``det_index`` + 3, or ``det_index`` - 126 to ``det_index`` + 1 in
narrow mode) and adds it to the span's sum until the falling-edge search ends. Those products
were measured at the gain before the change, and a real gain does not turn a product, so the
angle of the total is still 2 pi x 16 x CFO. Relative to the span they carry the weight
10^(-s / 10) for a gain step of s dB. For a weak packet, whose gain rises by 30 to 40 dB at
the detection, that is below a thousandth, while after a step down or with an empty span the
earlier sum dominates. This sum is cleared when the search ends and replaced at every restart
during the search, so a preempting detection does not inherit the old packet's products.
The reference model takes the first set after every packet's end at e + 19, and reads a
detection that leaves the gain unchanged as no restart, so its span reaches back to the last
restart and no earlier sum is added.

We tried the span without the earlier sum. At 30 dB with four transmit antennas and two
chains the falling edge came 3 or 4 sets late, and the products up to n_f - 16 that pair the
end of the short training with the guard of the long training moved the estimate by about
5 kHz. Ending the span 8 sets before the boundary removed that error (0.2 kHz), but both
versions moved 1-bit boundaries that sit on a step of the path rules by 2 sets in the
``dvr_sync`` bench, so the earlier sum stays.

A detection late in the short training can hide the falling edge. The first ready set after
the detection's gain change is set ``det_index`` + 45 (normal mode), and when that set is
already below the edge level, the short training ended somewhere between about 42 sets after
the detection and 17 sets before it. Taking the edge at that set would put the coarse
boundary at ``det_index`` + 30, which only suits the earliest of these ends. The unit
therefore places the coarse boundary of a hidden edge at ``det_index`` + 11. The fine search
reaches from 28 positions before its expected T2 to 35 after it, so it then finds a short
training that ended between 46 sets after the detection and 17 sets before it. A detection
taken more than 17 sets after the end of its short training (an in-progress take at the
acquisition timeout) can still time out.

For example, in the ``stray`` case with two chains on seed 2 the plateau in progress ends
just before the stray burst's timeout, and the next one qualifies on the last set of the
short training. The model's edge follows 24 sets later, inside the blind span. With the edge
taken at the first ready set, the boundary came 30 sets late and the acquisition timed out.
With the boundary at ``det_index`` + 11 the ``small_stray_end`` case of the ``dvr_sync``
bench places the T1 window on the true T1 start.

Packet tail
-----------

Packet control raises ``air_done`` at the end of the packet, with ``air_left``, but also
when it closes the packet early, for example on a header CRC failure or an unsupported
header, and a packet whose acquisition times out keeps going as well. The rest of such a
packet is still on air. The front end must not learn its DC estimates from it, and its end
produces the same transient in the correlator as the end of a packet at the search gain. So
``tail_active`` is set at every ``acq_timeout``, and at every ``air_done`` without
``air_left``, while a packet is on air. A packet that left the air has no tail. A full set of
the
tail is quiet when its summed power is more than 3 dB below the locked level, or no more than
3 dB above the search floor described below. The tail ends after 32 quiet sets in a row. The
locked level and the floor follow every later gain change, for example the return to the
search gain at ``air_done``. A detection clears the tail.

We need the 32 sets because the 32-set power of OFDM data dips 3 dB below the short
training's level for a few sets now and then. In the bench's ``lost`` capture it did so for
10 sets in a row about 1,300 sets into the 11,280-set packet. On the model's captures of 20
draws of the same packet the longest dip ran to 16 sets with four chains and to 26 with one.

When at least one full set of the tail was not quiet, the packet was still on air. Such a
tail has no age limit, because a body can be much longer than any limit we could give it (a
4,095-byte packet at MCS 0 lasts 5.5 ms). A tail whose full sets were all quiet ends after
4,096 sets at the latest. The receiver holds the DC estimates under the tail
(Microarchitecture, Top-level connections).

The end of a body produces the same transient as the end of a packet at the search gain, but
the tail ends only 32 quiet sets later, and a restart then would come after the transient
had qualified its plateau, or in the very tick of the decision. So the tail does not restart
the correlator. Instead ``tail_peak`` keeps the highest full set of the tail since it
started, since the last gain change or since the last fall, and a full set more than 3 dB
under it is the end of a body (``body_end``). It sets ``tail_peak`` to that set and keeps
the search blind for 48 sets (``blind_count``): the plateau's run stays at 0 and nothing
qualifies or is taken. The products that pair noise with the body's last sets are formed for
16 sets after its last sample and stay in the 32-set sums for 32 sets more, and the 32-set
power falls 3 dB once about half of its window has left the body, so each further 3 dB of
the fall starts the blind time again and the last start comes as the power reaches the
noise. A dip of the body makes the search blind as well, which only delays a plateau that
starts in it. A packet whose short training begins in the last sets of the body is taken
once the blind time is over, up to 48 sets later than its plateau would have allowed.

A detection on noise that times out locks a level that the noise never falls 3 dB below, but
the noise stays within 3 dB of the floor, so its tail ends 32 full sets after the timeout. In
the bench's ``noise_tail`` case it ends exactly then, and the receiver releases the DC
estimates 16 sets later.

A lost detection outside a packet on air leaves a packet that nothing follows either, so it
starts a tail as well, from the summed power of the lost plateau. Without it the DC
estimates learn the lost packet, and the end of the packet qualifies a plateau on noise that
counts as a second lost detection. The receiver also rewinds the DC estimates at a lost
detection, as it does at a detection.

Quiet air
~~~~~~~~~

``air_quiet`` tells the receiver that the DC estimates need not be held any longer under a
packet on air or a tail with a locked level (not the tail of an unknown packet). It is set at
a tick whose full set lies more than 12 dB (four times the 3 dB drop) below the locked level
of the tail (``tail_log``, which the detection or the lost plateau set and which follows
every gain change), and it is cleared at the next tick that does not, at every take and at
every ``det_valid``. In ``top_e2e.dc_unfollowed`` (large build, case 3) a body 40 dB over the
noise is quiet 38 sets after its last sample, with the last 3 dB fall of its end, so the
estimates learn again within the blind time that this fall starts (Microarchitecture,
Top-level connections).

We need it because the estimates that a detection rewound can hold a signal that nobody
followed, most often the packet's own short training learned by a fast start. Its residual
is about 18 dB under the packet's level and correlates perfectly at delay 16, so once the
packet has gone it would qualify plateaus on noise, in the acquisition window of a short
training alone and right after the blind time of a body whose tail still runs
(``top_e2e.dc_unfollowed``). OFDM data does not dip 12 dB, and a packet less than 12 dB over
the noise never gives quiet air, but then its residual is under the noise as well.

Search floor
~~~~~~~~~~~~

The search floor is the summed power that the search sees on noise, in the log units of
``log_power``. Full sets count when the search runs, no packet is on air or in flight, no
tail is active and the set is not above the detection threshold. The floor is the mean log
power of every block of 256 such sets, and a full set off the air more than 3 dB below it
takes its place at once and starts a new block. The floor is unknown from reset until the
first block is done (12.8 us of search in normal mode).

The floor moves with every gain change by the step in log units, like the locked level. It is
kept across a disable and a restart of the search, and a mode or mask change moves it by the
change in noise bandwidth and chain count (an octave, 32 units, per doubling of the enabled
chains, 51 units for three against one, and 34 units for the 0.48 of white noise that the
half-band filter of narrow mode passes). A mask with no chain makes it unknown again.

We take the mean rather than the least power of a block, because the 32-set power of noise
on one chain spreads by 0.7 dB (one standard deviation), and the least of a block lies 1.8 dB
below the mean. On 200,000 sets of simulated noise on one chain, 4 % of the sets stood more
than 3 dB above the least of their block, so a tail on noise could wait long for 32 quiet sets
in a row. No set stood 3 dB above the mean.

Tail of an unknown packet
~~~~~~~~~~~~~~~~~~~~~~~~~

Every start of the search with a known floor starts a tail: a rising ``CTRL.ENABLE``, the end
of a mode or mask change, and the rise of ``raw_in.dc_settled``. A packet may already be on
air then, and nothing follows it, so the DC estimates must not learn it. Such a tail has no
locked level, so only sets near the floor are quiet. On noise it ends after the correlator's
refill and 32 quiet sets, in the bench 83 sets after an enable and 98 after a mask change.
Over the body of a packet it ends once the 32-set window has left the packet and 32 quiet
sets have followed, about 70 sets after the packet's last sample, and the end of the body
keeps the search blind as above. A packet that arrives meanwhile is detected as usual, and the
detection
clears the tail.

The tail cannot help when the floor is still unknown, which is the case until the search has
seen 256 quiet sets after reset, nor while a newly enabled chain makes its fast start, which has
to learn from whatever is on air. The front end then looks after the estimates itself (see
``dvr_fe``, DC removal). A floor learned while such a body is on air lies at the
body's power, so a tail that starts over the body ends as it would on noise, and the first set
3 dB below that floor after the body moves it down.

Note that a rise of the noise by more than 3 dB while the search is stopped, for example
while the receiver is disabled, looks like a packet to this rule. The tail then lasts until
the next detection, with the DC estimates held at values that were right before the stop.

Monitors
--------

The power-rise monitor is the preemption rule above. The loss monitor starts at the packet's
own fine boundary (``boundary_valid``), so a short training without a long training closes on
the acquisition timeout, unless the check for T2 passes on noise (Microarchitecture, Packet
control). From then on it counts full sets whose summed power is more than
``PKT.LOSS_THRESHOLD`` dB below the locked level, and pulses ``signal_loss`` when
``PKT.LOSS_TIME`` x 16 consecutive sets have done so (a value of 0 turns it off). It pulses
once per packet. The preemption margin against the locked level and both loss fields are
taken from ``cfg`` at the packet's ``det_valid`` and kept to its end, so they match the
packet's snapshot in the register block. The plateau rule of the search keeps the live
``PKT.PREEMPT_MARGIN``.

A boundary from the decision of a preempting detection up to its ``det_valid`` belongs to the
packet that the detection replaces, because acquisition starts the new packet's search at
``det_valid``, so it does not start the monitor. Otherwise the new packet's monitor would run
from before its own long training, and a loss counted there, which packet control ignores,
would use up the packet's one pulse. The unit bench ties ``boundary_valid`` low and does not
check the monitor, which the top-level ``signal_loss`` and ``preempt_loss`` cases exercise.

Latency
-------

A set's decision is made 13 cycles after it arrives. ``det_valid`` follows 2 cycles later, and
``rf_gain`` changes on the next edge. ``coarse_valid`` and the loss and long-plateau strobes
come 1 cycle after the deciding set.

Multipliers
-----------

Sets arrive at least 3 cycles apart and a set's operands stay in their pipeline registers
until the next set overwrites them, so we share the correlator's multipliers over the cycles
of a set and keep every stage where it was. The set latency above does not change.

The delay products and powers use one product set (four 12 x 12 products for
r(n) conj(r(n - 16)) and two squares for the power) per two chains. Chain 2m is done in stage
0, and its product joins the sum of the first members there. Chain 2m + 1 is done in stage 1,
where the chain sum is completed on its way into the window lines. One 18 x 18 squarer
takes the real part of the normalized C in stage 7, the imaginary part in stage 8, where it is
added to the real part's square, and the rounded threshold THRESHOLD E / 256 in stage 9, where
the threshold test compares against it directly. The checker asserts that the stages sharing
a multiplier never hold a set at the same time and that the operands of the later stages are
unchanged since their set's first stage.

The table gives every product of the large build (4 chains) with its share of busy cycles at
one set every 3 cycles. The constant multiplications of the control logic (the margins and gain
steps times 32 / (10 log10 2), and the logarithms times 10 log10 2 / 2 for the gain law and the
RSSI) are built from adders, act on configuration or once per detection, and are left as they
are.

.. list-table::
   :header-rows: 1
   :widths: 34 12 18 18 18

   * - Product
     - Width
     - Count before
     - Count now
     - Busy now
   * - Delay-16 products, r(n) conj(r(n - 16))
     - 12 x 12
     - 16 (4 per chain)
     - 8 (4 per two chains)
     - 2/3
   * - Chain power, re^2 + im^2
     - 12 x 12
     - 8 (2 per chain)
     - 4 (2 per two chains)
     - 2/3
   * - Squares of the normalized C and the rounded threshold
     - 18 x 18, 17 x 17
     - 3
     - 1
     - 1
   * - THRESHOLD times normalized E
     - 8 x 16
     - 1
     - 1
     - 1/3

The threshold product is the one left under half of the cycles. It has no partner of its own
kind in the set's other cycles, and the squarer is busy in all three.

The 16-set line of samples for the delay-16 products (16 x 96 bits in the large build, 16 x 48
in the small one) and the 16-set history of the long sum (16 x 64 bits) are shift registers
that move once per set. Both have fewer than the 2,048 bits from which ``dvr_ram_2p`` can use
a macro, and as addressed arrays in flops they took 9,388 and 6,276 cells in synthesis, where
a shift register needs a flop and a hold multiplexer per bit. The window line is built from
2P 64x32 macros, five for its 32 x 150 bits in the large build and four for 32 x 102 bits in
the small one, and the long line (128 x 54 bits) from two 2P 256x32 macros in both builds.

Verification
------------

The testbench ``dv/tb/agc_det`` plays model waveforms through the library's ``dvr_wave`` and
``dvr_xcvr_model``, the same path as the top-level tests, and stands in for packet control. It
ends a real packet with ``air_done`` and ``air_left`` at its last sample and times any other
detection out 384
sets after it. Like packet control it puts every ``det_valid`` on air, and it fails a run when
a detection comes without ``det_preempt`` while its packet is on air, or when the gain moves
away from the detection's gain before the packet closes. Expected values come from
``gen.py``:

* the number of detections from the model receiver, or one per packet sent,
* the saturation steps from the clipping of the short training at each gain,
* the detection gain from the law above on the short training's power, within 1 (2 at 3 dB
  SNR, where a 32-set power estimate spreads by about 0.8 dB),
* RSSI from the capture's short-training power, within 1 dB (2 dB at 3 dB SNR),
* rejected long plateaus from the model's plateau rule.

The coarse boundary must be within 8 sets of the true end of the short training. The model's
falling-edge estimate falls between 3 sets early and 8 late on 50 ns multipath from 3 to 30 dB,
and the design's estimate between 2 early and 4 late in the runs below.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Case
     - Content
   * - ``weak``
     - One packet at -60 dBFS, gain raised at detection
   * - ``strong``
     - One packet at 0 dBFS, one saturation step
   * - ``saturate``
     - One packet at +30 dBFS that clips the whole short training at the search gain, two
       steps, then detection
   * - ``mp10``, ``mp30``
     - Four packets in 50 ns multipath at 10 and 30 dB
   * - ``noise``
     - 100,000 sets of noise, no detection
   * - ``stray``
     - The model's ``stray_trigger`` case at 3 dB: two detections, the packet's plateau
       qualifies just after the false trigger times out
   * - ``stray_late``
     - The same at 10 dB with 60 sets of short training left at the timeout, so the
       packet's plateau has already qualified and must be taken in progress
   * - ``tone``
     - The model's ``tone`` case: two detections and one long plateau
   * - ``tail``
     - One packet at 50 dB whose detection gain equals the search gain, with noise after
       it: one detection and none on the transient at its end
   * - ``tail_early``
     - The ``tail`` packet closed by ``air_done`` 400 sets after its start. ``tail_active``
       must be set from the close to the packet's end and fall within 64 sets after it, and
       no detection may follow
   * - ``lost``
     - Two MCS 0 packets of 400 bytes, 3,000 sets apart, with ``room`` low from the start to
       200 sets after the first one ends. The first packet gives exactly one lost detection
       in its short training and no detection, its tail must rise with the lost detection and
       fall within 64 sets after the packet's end (11,280 sets after its start), and no second
       lost detection may follow. The second packet is detected as usual.
   * - ``interferer``
     - 20,000 sets of the continuous OFDM interferer of ``top_e2e.interferer_dc`` (1 MHz off
       the carrier, 14 dB over the noise, clipping at the search gain) and no packet. No
       detection, at most 6 gain changes, and a final gain within 3 dB of the rise law on
       the capture's strongest-chain power (44 with four chains, 48 with two)
   * - ``small_*``
     - ``mp10``, ``tone``, ``stray``, ``stray_late``, ``interferer``, ``lost``,
       ``enable_body``, ``mask_body``, ``narrow_body``, ``noise_tail``, ``tail_meet``,
       ``tail_transient``, ``tail_dip`` and ``leave`` with two chains
   * - ``preempt``
     - The model's ``preempt`` case: a packet 10 dB stronger arrives in the middle of the
       first one's payload and is taken with ``det_preempt``
   * - ``race_timeout``, ``race_timeout_issue``
     - ``preempt`` with ``acq_timeout`` for the first packet 1 and 2 cycles after the
       preempting decision
   * - ``race_done``, ``race_done_after``
     - ``preempt`` with ``air_done`` for the first packet 1 and 3 cycles after the decision,
       the latter from a close in the cycle of ``det_valid``
   * - ``enable_body``, ``mask_body``, ``narrow_body``
     - The ``lost`` packet with room, detected as usual, then 2,000 sets into it
       ``CTRL.ENABLE`` cleared for 30 cycles, ``CTRL.CHAIN_MASK`` set to the lower half of the
       chains, or ``CTRL.NARROW`` set and cleared 3 cycles later (the bench has no decimator,
       so narrow mode would not change the noise). The tail of an unknown packet must rise
       within 64 sets of the change and end 0 to 80 sets after the packet's last sample, with
       no detection after the change. It ends 70 sets after the packet in every run.
   * - ``noise_tail``
     - Noise only, with ``DET.THRESHOLD`` written to 0 at set 2,000 and back to 0x80 at the
       detection, so that the noise itself qualifies a plateau. The detection times out, and
       its tail must end 32 to 64 sets after the timeout. It ends after 32.
   * - ``leave``
     - Four MCS 0 packets 2,000 sets apart, each leaving the air at its end: no tail may
       rise with their ``air_done``, a check that every case makes
   * - ``tail_meet``
     - 72 pairs of an MCS 0 packet whose acquisition times out while its body goes on and
       the same packet 4.5 to 7 dB weaker, starting 8 to 19 samples before the first one
       ends, so that the weak plateau qualifies about when the tail has seen 32 quiet sets.
       Every weak packet must be detected, and nothing else
   * - ``tail_transient``
     - Six timed-out MCS 0 packets on noise with ``DET.PLATEAU`` 16, short enough for the
       products of noise against a body's last sets to qualify a plateau: no detection after
       a body
   * - ``tail_dip``
     - ``tail_transient`` with each body faded 20 dB for 24 samples ending 38 samples before
       its end, so that the fall of the fade comes first
   * - ``race_mode``, ``race_mode_decision``
     - ``preempt`` with ``CTRL.NARROW`` changed in the cycle of ``det_valid`` and of the
       decision. The detection is dropped, and the packet is taken again after the restart,
       about 140 sets into its short training and without ``det_preempt``. Its gain step
       restarts the correlator, whose refill ends past the falling edge, so the coarse
       boundary comes 9 to 10 sets late and only its early bound is checked

``dvr_agc_det_chk`` checks the re-arm rules against its own model of them. After
``air_done`` the detector must be armed (off the air and not waiting to re-arm) within 120
cycles. After ``acq_timeout`` it must be armed at once if a ready set fell below the threshold
or a full set showed the power rise during the detection, and otherwise only after such a set,
with no detection and no lost detection in between. In the bench, ``stray`` and
``stray_late`` reach the armed-at-once case, but no case has a plateau that would qualify while
the detector waits, so a detector that never waited would still pass ``tone`` and ``stray``.
The checker also follows packet control's packet on air from ``det_valid``, ``acq_timeout``
and ``air_done``. It asserts that the unit is on air while packet control is and otherwise
only with a detection in flight (``a_on_air_with_packet``, ``a_on_air_own``), that a detection
while a packet is on air carries ``det_preempt`` (``a_preempt_on_air``), that a plateau
pending after a timeout is decided at a ready set (``a_take_at_ready``), and that the loss
monitor runs only after a boundary that came with no detection in flight since the last
taken decision (``a_loss_own_boundary``). The ``race_*`` runs
fire the first of these, or ``no_decision_in_restart`` and the bench's gain check, when the
rules of Detection in flight are taken out. It also asserts that no plateau is taken and no
detection issued while ``raw_in.dc_settled`` is low (``settled_before_take``). The bench has
no front end and holds that flag high, so this assertion is checked in the ``top_e2e`` runs.
Further assertions check that a packet that left the air starts no tail
(``no_tail_after_end``), that ``air_quiet`` rises only under a packet on air or a tail with a
locked level (``quiet_under_packet``), that a take clears it (``quiet_cleared_at_take``) and
that no set is decided on within 16 sets of a ``dc_restart`` off the air
(``dc_restart_ignores``). The bench ties ``dc_restart`` low, so that assertion is checked in the
``top_e2e`` runs.

``make formal`` proves the same rules on the control part with two chains (``dvr_agc_det``
proof). The outputs of ``dvr_agc_det_corr`` are cut, so the correlator's flags and logarithms
are free apart from one set per 3 cycles, a full set being ready, and every set being ready
after a ready one until the correlator restarts (its fill only grows between restarts). Packet
control is played as it is built. It takes every ``det_valid``, also in a cycle with a close or
a restart, a timeout ends the packet on air at once, and any other close, a restart included,
raises ``air_done`` one cycle later. Closes and restarts may come in any cycle, and so may changes of
``raw_in.dc_settled``, which the harness counts with the search state, so the races of
Detection in flight are part of the proof. Besides the re-arm rules it proves the agreement of
that section (on air while packet control is, and otherwise only with a detection in flight or
in the cycle of ``air_done``), that a detection while a packet is on air carries
``det_preempt``, that a plateau pending after a timeout is decided at a ready set, and that
the loss monitor starts only at the packet's own boundary. The unit without the rules of
Detection in flight fails the proof at step 4, and with a boundary in flight allowed to start
the monitor at step 3. The cover task reaches a timeout with a detection in flight,
``air_done`` in the cycle after ``det_valid``, a detection dropped by a restart, a saturated
set with a plateau pending, and a boundary with a detection in flight. The proof does not cover
the correlator's refill after the restart at ``air_done``, which also has to fit in the 2 us,
nor the power-rise compare, which it takes as given.
