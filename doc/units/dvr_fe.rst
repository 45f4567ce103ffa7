dvr_fe
======

``dvr_fe`` is the chain front end. It takes a sample set from the transceiver inputs by the
strobe rule, flags full-scale codes, removes DC on every chain and, in narrow mode, decimates
by 2 with a half-band filter. The result is the raw stream, which goes to AGC and detection
with a clip flag per set and a flag that the DC estimates have settled.
A copy of the raw stream is derotated by one NCO shared by all chains, can drop or repeat one
set on command, and goes to sync and the window buffer as the derotated stream.

Each chain has its own capture register, DC estimator and decimator, and every two chains
share a complex multiplier. The NCO, the slip stage and all control are shared. Nothing in the unit stalls, and every
stage is a fixed pipeline, so the latencies below hold for every set.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - Port
     - Dir
     - Description
   * - ``NUM_CHAINS``
     - param
     - Chains of the build (1 to 4)
   * - ``DC_SHIFT``
     - param
     - DC loop shift K, 7 by default
   * - ``clk``, ``rst_n``
     - in
     - Clock and synchronous active-low reset
   * - ``cfg_enable``, ``cfg_narrow``, ``cfg_chain_mask``
     - in
     - Live ``CTRL.ENABLE``, ``CTRL.NARROW`` and ``CTRL.CHAIN_MASK`` (``NUM_CHAINS`` bits)
   * - ``adc_valid``, ``adc_i``, ``adc_q``
     - in
     - Transceiver strobes and 12-bit codes, chain c in bit c and bits 12c+11 to 12c
   * - ``dc_hold``
     - in
     - 1 freezes the DC estimates (packet on air or in its tail until the air is quiet, gain
       settling)
   * - ``dc_loose``
     - in
     - High with ``dc_hold`` when only a packet tail of the detector holds, with no rewind
       owed. Such a hold does not freeze a stale estimate.
   * - ``dc_rewind``
     - in
     - One-cycle pulse at detection, returns every DC estimate whose snapshots are not stale
       to its older snapshot
   * - ``dc_relearn``
     - in
     - One-cycle pulse at a gain change or when the hold after a rewind ends, makes every DC
       estimate learn afresh with a fast start and its snapshots stale
   * - ``dc_raise``
     - in
     - High with a ``dc_relearn`` pulse whose change raised the gain, keeps the level watch's
       peak
   * - ``nco_freq``
     - in
     - Signed 24-bit NCO frequency in units of fs / 2^24, fs being the raw stream rate
   * - ``nco_jump_valid``, ``nco_jump``
     - in
     - One-cycle pulse and a signed 24-bit amount, in 2^-24 of a turn, added once to the NCO
       phase
   * - ``nco_reset``
     - in
     - One-cycle pulse at packet start, sets the NCO phase to 0
   * - ``slip_valid``, ``slip_insert``
     - in
     - Slip command, held until acknowledged. ``slip_insert`` 1 repeats a set, 0 drops one.
   * - ``slip_ack``
     - out
     - High in the cycle the command is executed (combinational from ``slip_valid``)
   * - ``raw_out``
     - out
     - ``dvr_raw_if.src``, see the table below
   * - ``rot_out``
     - out
     - ``dvr_sample_if.src``: derotated sets with drops and repeats applied
   * - ``sat_inc``
     - out
     - One-cycle pulse per accepted set in which chain c has a full-scale code (``CNT_SATc``)
   * - ``drop_inc``
     - out
     - One-cycle pulse per reference strobe dropped by the strobe rule (``CNT_DROP``)

The raw interface ``dvr_raw_if`` carries these members from the front end to ``dvr_agc_det``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Member
     - Description
   * - ``valid``, ``data``
     - Strobe and the DC-removed sets of all chains, decimated in narrow mode, not derotated
   * - ``clip``
     - Valid with ``valid``, an enabled chain had a full-scale code in the captured sets of
       this raw set (see Sample capture)
   * - ``dc_settled``
     - Level, the fast start of every enabled chain's DC estimate is done (see DC removal).
       Low while the unit is disabled or no chain is enabled.

Disabled chains read 0 on both outputs. The counter strobes go straight to the register
block, which also raises ``IRQ_STATUS.DROPPED`` from ``drop_inc``.

Sample capture
--------------

Every chain copies its I and Q into a hold register in each cycle in which its own
``adc_valid`` bit is high. The reference chain is the lowest enabled chain. When it strobes
in cycle t and the strobe is accepted, the set is formed at the end of cycle t+1 from each
enabled chain's latest strobe up to and including cycle t+1. A chain that strobes in t-1, t or
t+1 is therefore in step. The set is at the DC stage in cycle t+2.

A reference strobe is dropped when it comes 1 or 2 cycles after the last accepted one, and
``drop_inc`` pulses in the next cycle. The gap is always measured from the last accepted
strobe, and longer gaps are accepted as they come. For example, reference strobes in cycles
10, 12, 13 and 17 give sets from 10 and 13 and 17, and one drop (12).

An accepted set in which a chain's I or Q is -2048 or +2047 pulses that chain's ``sat_inc``
in cycle t+3. The check is made on the codes as captured, before DC removal, so it counts
every accepted set at 20 MS/s in both modes.

The same check gives the clip flag that the AGC steps its gain on. In normal mode
``raw_out.clip`` is set with raw set n when any enabled chain pulses ``sat_inc`` for accepted set
n. In narrow mode raw set o is made from accepted sets up to 2o+1, and its flag is set when
either accepted set 2o or 2o+1 had a full-scale code, with the sets numbered as for the
decimator below. The flag leads the filtered samples by the filter's group delay of about 10
raw sets, which only makes the AGC react earlier. We flag the captured codes rather than the
raw stream because the half-band filter averages clipped peaks below full scale, and
because DC removal moves a clipped code away from the rail on one side. Looking at the
decimated stream, the AGC would let the narrow half of ``top_e2e.interferer_dc`` clip
hundreds of captured samples in the large build without ever stepping the gain down for the
interferer.

DC removal
----------

Each chain and rail keeps an estimate A in units of 2^-12 LSB. For input code x[n] the output
and the update are

.. math::

   y[n] = \mathrm{sat}_{12}\left(x[n] - \left\lfloor \frac{A[n] + 2^{11}}{2^{12}}
   \right\rfloor\right),
   \qquad
   A[n+1] = A[n] + \left\lfloor \frac{2^{12} x[n] - A[n]}{2^{K}} \right\rfloor

with K = ``DC_SHIFT`` = 7, and sat_12 limiting to -2048 to +2047. A set leaves A unchanged
when ``dc_hold`` is high in its DC stage cycle (t+2 of its reference strobe), but the held
estimate is still subtracted. We run the estimator at 20 MS/s ahead of the decimator in both
modes.

An offset belongs to the chain's capture at a given gain, not to the mode, so the estimates are
kept across changes of ``cfg_narrow``, ``cfg_chain_mask`` and ``cfg_enable``. A chain's
estimate and snapshots are cleared to 0 at reset, while the chain is not enabled and by the
level watch described below. A chain that is enabled again therefore starts from 0, and the
other chains keep their estimates. Keeping them across ``cfg_enable`` matters, because a
fast start that runs while a packet arrives learns the packet's
short training as offset (a part period of it has a mean of about an eighth of its amplitude
over 64 sets), and the detector then takes the residual for a plateau.

Every cleared estimate starts with a fast start, and a ``dc_relearn`` pulse starts one as
well. The unheld sets from there are counted from k = 0 per chain, and set k updates A with
the shift min(K, b(k)) in place of K, where b(k) is the bit length of k (0 for k = 0, 1 for
k = 1, 2 for 2 and 3, and so on). The first set therefore replaces the estimate, and the shift
reaches K at k = 64. Up to there the update is close to a running mean of the sets since the
start, so the old estimate is forgotten within a few sets and the error falls as the input
noise over the square root of k. A pulse acts on the sets whose DC stage comes after its
cycle, and it also restarts the snapshot period count (see below).

Set k = 0 leaves the DC stage as 0 on both rails. Its residual against the estimate that the
start discards would otherwise stay in the detector's delay-16 products for up to 48 sets, and
a single set 11 LSB off, after an estimate rewound to a learned short training, is enough to
qualify a plateau of 8 sets on noise.

From a clear or a ``dc_relearn`` until set k = 63 has updated the estimate, the chain's
snapshots are stale. In the cycle after that set both snapshots take the estimate, and only then
do marks and rewinds act on the chain again. A rewind therefore never returns an estimate to a
value from before its last clear or relearn, and a ``dc_relearn`` in the cycle of a
``dc_rewind`` wins over it.

A cleared chain counts as fresh until its fast start is done, which is the cycle after its
64th unheld set, and from then on the chain is settled. ``raw_out.dc_settled`` is high when
every enabled chain is settled, one cycle later, so in normal mode without holds it is low
with raw sets 0 to 63 after the enable and high from raw set 64 on. ``dvr_agc_det`` takes no
plateau before that. After the fast start the error of the estimate is that of a mean of 64
sets, noise of sigma rms per rail over 8. With 4 LSB rms, the residual after rounding must stay
within 1.5 LSB rms and within 3 LSB from the 64th set on.

We need the fast start because a DC residual correlates perfectly at delay 16. Started from 0
at the full shift, an estimate of a static offset of up to 40 LSB on quiet air (noise of about 2
LSB rms) would still be more than half off 64 sets after the enable. The detector would take
the residual for a plateau soon after the enable (``top_e2e.saturation_offset``), and every
detection would rewind the estimates to a snapshot from before they had converged. We keep the
estimates across a mode change for a similar reason. A packet can arrive 45 sets after the
change (``top_e2e.back_to_back``), and a snapshot taken 32 sets into a fresh start carries
about 0.18 of the noise's rms, which on 1.45 LSB rms of noise was enough for a false detection.

A relearn does not make the chains fresh. Its fast start runs while the detector is armed,
because a packet whose short training clips must be detected after the saturation steps it
causes.

Once the fast start is done, a step d of a constant offset decays as d (1 - 2^-7)^n, which is a
time constant of 128 sets (6.4 us). A residual within 2 LSB after rounding needs an error
below 2.5 LSB, which takes about 128 ln(d / 2.5) sets, for example 559 sets for d = 200. The floor in the update leaves the
estimate at most 2^-5 LSB below a constant input, so the held value rounds to d unless noise
moved it. The estimator should be held for the whole packet and during the 16 sets after a gain
change, because it would otherwise follow the packet's own low-frequency content and the
settling transient.

The hold can only start at detection, and by then the estimator has already run over part
of the short training. Its tones at multiples of 1.25 MHz pass the loop with a gain of about
0.02, so a short training 40 dB above the noise leaves an error of around 1 LSB in the held
estimate. That error stays in the raw stream after the packet until the loop has forgotten
it, and on noise of under 1 LSB rms it correlates perfectly at delay 16. After a packet
40 dB over the noise it would qualify a plateau about 70 sets after almost every packet end,
and each false detection would hold the estimate again for its acquisition timeout.

To avoid this, each chain keeps two snapshots of its estimate. Every ``STF_LEN`` (160) sets
with ``dc_hold`` low, counted at the DC stage, the newer snapshot takes the estimate and the
older one takes the newer. In narrow mode the period is 320 sets, because the estimator
runs at 20 MS/s there. A ``dc_rewind`` pulse copies the older snapshot into the estimate and
into the newer snapshot and restarts the period count. The older snapshot is between one and
two periods old, counted in unheld sets, so when the estimate was learning before the
packet it predates nearly every short training that can still be acquired. A detection up
to 17 sets after the end of its short training, which the
hidden-edge rule of ``dvr_agc_det`` still acquires, can find up to 17 of its sets in the older
snapshot, where the loop gain of 2^-7 keeps their weight small. A rewind
acts on the sets whose DC stage comes at least 2 cycles after the pulse, and the set in the
DC stage in the pulse cycle does not update the estimate. A clear of the chain clears both
snapshots.

The receiver pulses ``dc_rewind`` with every detection. A false detection on noise rewinds
to an estimate that is just as good. The detection's own gain change relearns, so a
preempting detection finds the snapshots stale and leaves the estimate at the value restored
at the first detection, where the hold has kept it.

A snapshot holds whatever the estimate learned before it, and that may be a signal that nobody
followed. A fast start that runs over a packet's short training (the packet arrives within 64
sets of an enable, a chain enable, a clear by the level watch or the end of a reset) ends with
both snapshots at the estimate it learned there, and an estimate that has learned an interferer
carries it in every snapshot until the level watch clears it. A detection soon after rewinds to
such a value. A fast start that begins 3 sets before a 40 dB packet ends 3 to 6 LSB from the
estimate that noise alone gives. The packet is decoded with it, since the residual lands on the
unused DC subcarrier, but held on into the search after the packet or its tail, the residual
would qualify a plateau there, about 75 sets after the packet's end with the reset ``DET``
fields. The receiver therefore ends the hold on quiet air and pulses ``dc_relearn`` at the end
of every hold that follows a rewind (Microarchitecture, Top-level connections). After the
relearn the estimates start again as a running mean, whatever they held before, and their
stale snapshots keep any later detection from rewinding to the old value.

Between packets the estimates learn at whatever gain the AGC holds, and the receiver pulses
``dc_relearn`` with every change of ``rf_gain``, in the first cycle of the settling hold that
follows it.

The relearn is needed because the estimator's own noise is the input noise divided by 16
(K = 7), so an estimate carries noise on the scale of the gain it was learned at. After a
false detection on noise the gain is raised by 25 to 50 dB, and noise of around 45 LSB rms
there moves the estimate by about 3 LSB. Back at the search gain, where the noise can be
below 1 LSB rms, such an error is a strong DC component, and it qualified the next false
plateau. The same happens downwards. A continuous interferer that clips at the search gain
leaves an estimate with tens of LSB of error there, and 20 dB lower that error is comparable
with the interferer itself and correlates at delay 16 above the detection threshold. With the
relearn the estimate always belongs to the gain in use, and a transceiver whose offset
changes with the gain is followed as well. Learning only at the search gain would leave a held
gain with a frozen estimate (for example the offset of 60 LSB of ``top_e2e.interferer_dc``,
never learned while the interferer holds the gain down).

The receiver holds the estimates through the tail of a packet that it finds on air when the
search starts (``dvr_agc_det``, Packet tail), but only once the detector knows the noise floor
and the estimates have settled. The other cases are left to the front end. A settled estimate
over which the search starts in a packet body learns the body at the full shift, and the fast
start after reset, or of a chain that is enabled again, learns it as a running mean with an
error of about an eighth of the body's level per rail. Either way its residual correlates at
delay 16 once the body has gone.

So every start of an estimate (a clear or a ``dc_relearn``) and every restart of the unit
(reset, an enable, a mode or mask change) begins a level watch of each chain, which every
rewind ends. A restart of the unit keeps the peak of a running watch, because the detector's
tail of an unknown packet holds the chains from the start of the search for as long as a body
lasts, and a fresh peak would then never see a learned block. The watch sums the absolute values of I and Q of the step from the previous set, so
that no offset, nor a change of it, counts, over blocks of 16 sets from the second set that
the estimate learns from after the start. The peak is the largest block since the start whose
sets all updated the estimate. A block, held and paused sets included, that ends below an
eighth of the peak, with the peak at 8 LSB a set or more, means that the signal the estimate
learned from has gone. The chain then clears itself, its estimate and both snapshots, and
makes a new fast start on what follows, so ``dc_settled`` falls for at least 64 sets. Noise
at the search gain stays well below 8 LSB a set, so noise alone never clears a chain.

The clear has to come before the detector takes the residual for a plateau, which with the
reset ``DET`` fields happens about 70 sets after the body. Blocks of 16 sets clear the chain 16
to 32 sets after the body (set 528 in the ``body`` case, 28 sets after it). Over such short
blocks of a noise-like body the smallest block stays above a fifth of the peak in normal mode,
but in narrow mode, where the body fills half the band at the capture rate, it comes close to
an eighth, hence the 18 dB fall. Held sets count because a learned body often ends while the
detector's tail or another chain's fast start holds the chain, and the residual would
otherwise qualify a plateau as soon as the hold ends.

A ``dc_relearn`` with ``dc_raise`` high keeps the peak of a running watch. The AGC lowers the
gain for a loud body and raises it again once the body has gone, so this relearn often comes
just after the fall. It learns the noise afresh, but the snapshots still hold values from the
body, and a fresh peak would hide the fall from the watch. A relearn that lowers the gain
starts with no peak, because the signal that caused the step goes on at a lower level.

A hold with ``dc_loose`` high, a packet tail of the detector alone with no rewind owed, does
not freeze a chain whose snapshots are stale. The search starts such a tail, one of an unknown
packet, at an enable and at a mode or mask change, and a relearn that a disable or a change in
a packet brings on, or one that began a few sets before the change, would otherwise keep the
value it discards or a mean of a few sets in the raw stream through the whole tail. The same
holds for the tail of a packet whose hold quiet air had already ended: a gain change there
starts a relearn, the detector's refill after it ends the quiet air, and the tail would then
hold the first few sets of the relearn. The chain learns on instead, and the level watch
clears it if it learns a body that then ends. A settled chain is held by a tail as by any
other hold.

While an enabled chain makes its fast start, the settled chains at the full shift pause,
because a packet that nobody follows may be on air (a chain enabled in the middle of one). The
search is stopped then anyway, and the detector's tail takes over once the new chain has
settled. A chain in the fast start of a relearn goes on, so that it is done before the search
starts. Paused as well, its relearn would run on the first sets after the new chain has
settled, which in ``top_e2e.late_chain_mask`` are the short training of the next packet, and
that packet's RSSI would read 5 dB high.

A packet whose short training clips at the current gain steps the gain down and relearns on the
short training itself. Its detection keeps the relearn's estimate, a running mean over part of
the short training, or, once that fast start is done, rewinds to the snapshots it took at its
end. The short training has no DC, so the error is its mean over a part period divided by the
number of sets, and the detection's gain change shrinks it against the packet. Packets whose
gain moved by up to 32 steps in their short training decode bit-exact with their records in
``top_e2e.saturation``, ``top_e2e.saturation_slope`` and ``top_e2e.interferer_dc_slope``, the
last two with the transceiver model's offset moving by 1 LSB per gain step.

Half-band decimator
-------------------

In narrow mode every chain passes through a 39-tap half-band filter and keeps every second
output. The integer taps h[k], k = 0 to 38, are h[19] = 2^15, h[19 - (2j+1)] = h[19 + (2j+1)]
= c_j for j = 0 to 9, and 0 at the other even offsets from the centre.

====  =======  ====  =======
j     c_j      j     c_j
====  =======  ====  =======
0     20728    5     -830
1     -6564    6     487
2     3550     7     -265
3     -2163    8     128
4     1351     9     -56
====  =======  ====  =======

Input sets are numbered from 0 at the first DC-removed set after a restart, with zeros before
it. Output o is made when input 2o+1 arrives:

.. math::

   y[o] = \mathrm{sat}_{12}\left(\left\lfloor \frac{\sum_{k=0}^{38} h[k]\, x[2o+1-k] + 2^{15}}
   {2^{16}} \right\rfloor\right)

The taps come from a Remez design for a 4.0625 MHz band edge (26 subcarriers of 156.25 kHz)
and are written by ``rtl/gen_fe_tables.py``, which also writes the NCO table. The quantized
filter has 0.0094 dB of ripple up to 4.0625 MHz, a gain of -0.005 dB at DC and at least
65.2 dB of rejection from 5.9375 MHz, the first frequency that aliases into the band. The
group delay is 19 input samples (0.95 us).

The odd inputs feed a 20-deep line that holds both members of every coefficient pair, and the
even inputs a 10-deep line whose oldest entry is the centre sample. Only an odd input shifts
the pair line, and odd inputs are at least 6 cycles apart, so the line stays still while two
multipliers per rail work through the ten pairs in five cycles.

NCO and derotation
------------------

The NCO holds a 24-bit phase P. Set k on ``raw_out`` is derotated with P_k, and the phase then
steps by the ``nco_freq`` value present in that cycle, modulo 2^24. The first set on
``raw_out`` in or after a cycle with ``nco_reset`` high uses phase 0, and so does the first set
after a restart. Because the phase steps once per raw set, the frequency unit is fs / 2^24 with
fs = 20 MHz, or 10 MHz in narrow mode, as in the record's CFO field. In a cycle with
``nco_jump_valid`` high the phase also moves by ``nco_jump``, once, whether or not a set steps
it in that cycle. Acquisition uses the jump with its fine correction (see ``dvr_sync``).

The phase is rounded to 1/1024 of a turn, i = floor((P + 2^13) / 2^14) mod 1024, and a
257-entry quarter-wave table gives C = round(32767 cos(2 pi i / 1024)) and
S = round(32767 sin(2 pi i / 1024)). The multiplier returns

.. math::

   \mathrm{re} = \mathrm{sat}_{12}\left(\left\lfloor \frac{x_{re} C + x_{im} S + 2^{14}}{2^{15}}
   \right\rfloor\right), \qquad
   \mathrm{im} = \mathrm{sat}_{12}\left(\left\lfloor \frac{x_{im} C - x_{re} S + 2^{14}}{2^{15}}
   \right\rfloor\right)

which is x exp(-j 2 pi P / 2^24). A received tone at +f Hz comes out at DC when ``nco_freq``
is f / fs x 2^24, so a positive frequency removes a positive CFO. For a sample of magnitude
``|x|`` well below full scale, the phase error against the exact phase 2 pi P / 2^24 is at most
0.1768 degrees (half a table step plus the table's amplitude rounding) plus
asin(0.7072 / ``|x|``) for the output rounding. That is 0.20 degrees at a magnitude of 1500. A
sample near full scale can saturate after rotation.

Drop and insert
---------------

A slip command is a request that the window unit holds until ``slip_ack``. The acknowledge is
high in the cycle a derotated set reaches the slip stage while ``slip_valid`` is high, so the
command takes effect on the next set to arrive. A drop leaves that set out of ``rot_out``. An
insert sends the set and sends it again in the next cycle, so around an insert two sets arrive
one cycle apart and the receiver of ``rot_out`` must be able to take a set in every cycle.
The raw stream and the NCO phase are not affected by slips.

Restart
-------

The unit restarts while ``cfg_enable`` is low or no chain is enabled, and for one cycle after
``cfg_narrow`` or ``cfg_chain_mask`` changes, which covers reset as well. A restart clears the
strobe gap, the snapshot period count, the decimator lines and input count, the NCO phase,
the sets in flight and a pending repeat. Strobes during a restart are neither taken nor
counted. The DC estimates are cleared only as given under DC removal.

Latency and throughput
----------------------

Latency is counted in cycles from the reference strobe of the newest set that an output uses
(in narrow mode the odd input 2o+1) to the cycle in which the output is valid.

==============  ===========  ===========
Output          Normal mode  Narrow mode
==============  ===========  ===========
``sat_inc``     3            3
``raw_out``     4            13
``rot_out``     11           20
==============  ===========  ===========

Both outputs carry one set per accepted input set in normal mode and one per two in narrow
mode, so the unit keeps up with one set every 3 cycles at the input.

Multipliers
-----------

A derotated set and its cosine and sine stay in their registers for at least 3 cycles, so we
share one complex multiplier (four 12 x 16 products) between two chains. Chain 2m goes through
multiplier m in the first cycle of the set and chain 2m + 1 in the second. The products are
rounded and saturated per chain as above, and the whole set leaves together in the fourth
cycle, which keeps the latency of 11 cycles (20 in narrow mode). An odd chain count leaves the
last multiplier with one chain. The checker asserts that no set arrives while a second member
is in the multiplier, that the set and the cosine and sine are unchanged in that cycle, and
that every rotated set leaves exactly 4 cycles after it arrived.

The half-band decimator keeps its two multipliers per rail, which work 5 of the 6 cycles
between odd inputs in narrow mode and are idle in normal mode. The NCO table holds the first
octant of the sine and of the cosine (two tables of 129 entries instead of two quarter-wave
reads of 257 entries). A position past the octant reads the mirrored position, 256 minus the
offset, and swaps the two values, so the table returns the same codes as before.

The table below gives every multiplier of the large build (4 chains) with its share of busy
cycles at the top rate of one set every 3 cycles, and in narrow mode (one raw set every 6
cycles).

.. list-table::
   :header-rows: 1
   :widths: 30 12 14 14 15 15

   * - Product
     - Width
     - Count before
     - Count now
     - Busy, normal
     - Busy, narrow
   * - Derotation, x C and x S per rail
     - 12 x 16
     - 16 (4 per chain)
     - 8 (4 per two chains)
     - 2/3
     - 1/3
   * - Half-band pair times coefficient
     - 13 x 16
     - 16 (4 per chain)
     - 16
     - 0
     - 5/6
   * - NCO table
     - 16 bit
     - 2 x 257 entries
     - 2 x 129 entries
     - 1/3
     - 1/6

The small build has 4 derotation and 8 half-band products. The derotation of narrow mode and
the idle half-band multipliers of normal mode are the two places below half of the cycles.
Putting the derotation on the half-band's multipliers would fill both, because in narrow mode
the half-band leaves exactly one free cycle in 6, but it costs a cycle of narrow-mode latency
and has not been done.

Verification
------------

The testbench ``dv/tb/fe`` drives strobes and codes cycle by cycle from ``gen.py`` and compares
every set on both outputs bit for bit against a NumPy model of the rules on this page. It also
checks the clip flag of every raw set and the counter strobes and measures the figures below
from the RTL outputs. The runs cover
the 4-chain and the 2-chain build. The bound checker ``dv/chk/dvr_fe_chk.sv`` asserts the output
spacing, repeat placement, the slip handshake, the counter strobes, the derotation
schedule, that ``dc_rewind`` comes only with ``dc_settled`` and that ``dc_raise`` comes only
with ``dc_relearn``. Its ``dvr_fe_dc_chk``, bound to every chain, asserts that a rewind leaves
the estimate alone from a clear or relearn until the fast start is done
(``a_no_rewind_in_start``) and that both snapshots take the estimate then
(``a_snapshots_at_start_end``). Run it with
``python3 dv/run_tests.py fe``.

.. list-table::
   :header-rows: 1
   :widths: 18 44 38

   * - Case
     - Stimulus and check
     - Measured
   * - ``dc_large``, ``dc_small``
     - Model packet at -20 dBFS after a 2,400-sample lead, DC offsets of 40 to 200 LSB that
       step on at sample 200, after the fast start, ``dc_hold`` over the packet. Settling from
       the step to 2 LSB within 10 % + 8 sets of 128 ln(d / 2.5), residual during hold
       constant and within 1.5 LSB.
     - Settling within 31 sets of the formula for every offset, residual 0 or 1 LSB
   * - ``dc_narrow``
     - The same packet in narrow mode, bit-exact only
     - Pass
   * - ``rewind_large``, ``rewind_narrow``, ``rewind_small``
     - The ``dc`` packet with the hold starting 120 sets into it (240 in narrow mode) and a
       rewind there. Bit-exact, and the residual over the held part within 1.5 LSB as in
       ``dc``.
     - Pass
   * - ``relearn_large``, ``relearn_small``
     - Noise of 400 LSB rms per rail with the ``dc`` offsets, then a 20 dB step to 10 LSB rms
       with other offsets of 30 to 120 LSB, 16 held sets and a ``dc_relearn`` pulse at the
       step. Bit-exact, and the rms residual from 100 sets after the hold within 1.5 LSB on
       every rail.
     - Last residual above 3 LSB at most 55 sets after the step, rms 0.5 to 0.8 LSB
   * - ``body_large``, ``body_small``
     - Noise of 4 LSB rms per rail with the ``dc`` offsets and a body of 200 LSB rms per rail
       from the enable to set 500, then a rewind and a hold from set 800. Bit-exact, and the
       residual during the hold within the ``startup`` limits.
     - Residual 0 or 1 LSB. Without the watch the residual was 7 LSB (4 LSB small)
   * - ``body_mask_large``, ``body_mask_small``
     - The ``body`` stimulus with the body from set 300 to 900 and the last chain enabled at
       set 500, held from 300 to 500 (the packet on air that the mask change closes) and from
       the new chain's settle to 80 sets after the body (the detector's tail), then a rewind
       and a hold from set 1,200. Bit-exact, and the residual during the hold within the
       ``startup`` limits on every chain.
     - Residual 0 or 1 LSB, the new chain cleared 16 sets after the body. Without the watch
       and the hold of the settled chains the residual was 28 LSB (45 LSB small)
   * - ``body_hold_large``, ``body_hold_small``
     - The ``body_mask`` run, with the residual also checked from 32 sets after the hold that
       ends 80 sets after the body
     - Residual at most 0.66 LSB rms, largest 1 LSB. When the watch measured learned sets
       only, the new chain was still at 16.8 LSB rms (14.4 LSB small)
   * - ``enable_body_large``, ``enable_body_small``
     - The ``body`` noise and offsets, a rewind and a 100-set hold at set 300 (the watch ends
       there and no relearn follows), then a disable from set 600, and the enable again in a
       body that lasts to set 1,100. A rewind and a hold from set 1,400. Bit-exact, and the
       residual from 64 sets after the body and during the hold within the ``startup``
       limits.
     - Residual at most 1.24 LSB rms, largest 2 LSB, every chain cleared 27 sets after the
       body. Without the watch from the enable, 2.0 LSB rms during the hold (2.4 LSB rms and
       5 LSB from 64 sets after the body, small)
   * - ``relearn_body_large``, ``relearn_body_small``
     - The ``body`` noise and offsets with a body from set 300 to 1,100, a relearn that lowers
       the gain 20 sets into it and one with ``dc_raise`` 4 sets after it, each with 16 held
       sets, then a rewind and a hold from set 1,400. Bit-exact, and the residual during the
       hold within the ``startup`` limits.
     - Residual 0 or 1 LSB, every chain cleared 36 sets after the body. With a fresh peak at
       the raise, the rewind found a snapshot from the body, 11 LSB off (6 LSB small)
   * - ``relearn_rewind_large``, ``relearn_rewind_small``
     - Noise of 4 LSB rms per rail with the ``dc`` offsets, then at set 3,000 other offsets
       of 30 to 120 LSB with a relearn and 16 held sets, a rewind 30 sets into the relearn's
       fast start with a 100-set hold, and a rewind and a hold from set 3,400. Bit-exact, and
       the residual from set 3,200 within the ``startup`` limits.
     - Residual at most 0.95 LSB rms, largest 1 LSB. With the rewind restoring the snapshot
       from before the relearn, 172.7 LSB rms
   * - ``joint_large``, ``joint_small``
     - The offsets of ``relearn_rewind`` step at set 3,000 with no relearn, and 100 sets
       later a rewind and a relearn come in the same cycle. Bit-exact, and the residual from
       64 sets after the relearn within the ``startup`` limits.
     - Residual at most 0.46 LSB rms, largest 1 LSB. With the rewind winning, 28.6 LSB rms
   * - ``loose_large``, ``loose_small``
     - The ``relearn_rewind`` step and relearn, then from 20 sets into its fast start a hold
       with ``dc_loose`` to the end. Bit-exact, and the residual from 64 sets into the hold
       within the ``startup`` limits.
     - Residual at most 1.0 LSB rms, largest 1 LSB
   * - ``watch_body_large``, ``watch_body_small``
     - The ``body`` noise and offsets with a body from set 300 to 1,100 that the settled
       estimates learn, a disable after set 600 and the enable again, a hold from there to 80
       sets after the body (the detector's tail of an unknown packet), then a rewind and a
       hold from set 1,400. Bit-exact, and the residual from 32 sets after the first hold
       and during the second within the ``startup`` limits.
     - Residual at most 1.0 LSB rms, largest 1 LSB. With a fresh peak at the enable, 3.65 LSB
       rms (5.08 LSB rms small)
   * - ``startup_large``, ``startup_narrow``, ``startup_small``
     - Noise of 4 LSB rms per rail with the ``dc`` offsets from the enable on. Bit-exact, the
       residual from raw set 64 within 1.5 LSB rms and 3 LSB on every rail, and
       ``dc_settled`` low with raw sets 0 to 63 and high from 64 on (normal mode)
     - Residual 0 to 0.50 LSB rms, largest 2 LSB. Without the fast start, chain 0's real
       rail (offset 150) kept 21.6 LSB rms (15.6 in narrow mode)
   * - ``mode_large``, ``mode_small``
     - The ``startup`` stimulus for 1,500 sets in narrow mode, then normal mode from an idle
       gap. Bit-exact, and the residual from the first normal-mode set within the
       ``startup`` limits.
     - Residual at most 0.32 LSB rms, largest 1 LSB. With the estimates cleared at the
       change, 31 LSB rms and 150 LSB on the same rail
   * - ``sat_large``, ``sat_small``
     - Clipped model packet at 0 dBFS with chain 1 disabled, exact count per chain and the
       clip flag of every raw set
     - 17, 0, 20, 200 (large) and 61, 0 (small), as the model, with 227 and 61 raw sets
       flagged
   * - ``sat_narrow``, ``sat_small_narrow``
     - The same in narrow mode, where the flag covers both captured sets of a raw set
     - The same counts, with 202 and 54 raw sets flagged
   * - ``rot_large``, ``rot_narrow``, ``rot_small_narrow``
     - Tone at 1.3 MHz and amplitude 1500, six frequency changes and resets. Phase error of
       every sample against the exact phase within the bound above.
     - Largest error 0.195 degrees, rms 0.083 degrees
   * - ``jump_large``, ``jump_narrow``, ``jump_small``
     - The ``rot`` stimulus with three phase jumps, one on the set of a frequency change, and
       the bench's phase bookkeeping adding each jump once
     - Largest error 0.195 degrees, rms 0.099 degrees
   * - ``decim_large``, ``decim_small``
     - Tones of amplitude 1600 from 0 to 4.0625 MHz and from 5.9375 to 9.9 MHz. Passband gain
       within 0.01 dB of the filter, ripple within the filter's plus 0.01 dB, rejection at
       least 60 dB.
     - Ripple 0.013 dB, rejection at least 62.4 dB
   * - ``strobe_large``, ``strobe_small``
     - Chain 0 disabled, other chains skewed by up to one cycle (5 % by two, 5 % missing),
       gaps of 4 to 7 cycles, early reference strobes. Exact drop count.
     - 178 and 196 drops, as the model
   * - ``slip_large``, ``slip_narrow``, ``slip_small``
     - Random drops and inserts. Set count, order and repeats.
     - 55 drops and 52 inserts (large), all sets in order
   * - ``restart_large``, ``restart_narrow``, ``restart_small``
     - Random sets, then a chain mask change that disables chain 0 during an idle gap.
       Bit-exact against the model restarted after the change with the other chains' DC
       estimates kept.
     - Pass, the reference moves to chain 1
   * - ``rate_large``, ``rate_narrow``, ``rate_small``
     - Strobes every 3 cycles. Every set leaves, spaced exactly 3 (6) cycles.
     - Latency 4 and 11 cycles (normal), 13 and 20 (narrow)
