# Dover-RX

Dover-RX is a MIMO-OFDM baseband receiver for a long-range drone video and telemetry link.
It takes 12-bit I/Q samples at 20 MS/s from up to four receive chains, decodes one to four
spatial streams (64-point FFT, 48 data and 4 pilot subcarriers, BPSK to 64-QAM, punctured
K=7 convolutional code with soft Viterbi decoding) and returns each packet's payload and a
status record over AXI4-Stream. Everything runs on one 60 MHz clock. The large build has
four chains and four streams, the small build two and two, both from one RTL through the
`NUM_CHAINS` and `NUM_STREAMS` parameters of `dvr_rx`.

## Block diagram

```
            chains 0..N-1 (12-bit I/Q, valid)                 rf_gain (7 bit)
                 |                                                  ^
                 v                                                  |
   +---------+  raw   +-------------+  detection, coarse timing/CFO |
   | dvr_fe  |------->| dvr_agc_det |-------------------------------+
   | DC, sat,|        +-------------+          |
   | decim,  |  derotated   +----------+  NCO  |     +--------------+
   | NCO     |------------->| dvr_sync |<------+---->| dvr_pkt_ctrl |<--- events, figures
   +---------+      |       +----------+  boundary   | packet table |----> params, flush
                    v                              +--------------+        by tag
             +-------------+  bursts  +---------+  bins  +-----------+
             | dvr_fft_win |--------->| dvr_fft |------->| dvr_fdbuf |
             +-------------+          +---------+        +-----------+
                                                           |   |   |
                         +-----------+   +---------------+ |   |   |
                         | dvr_chest |-->| dvr_mimo_prep |<+   |   |
                         +-----------+   +---------------+     |   |
                               |  pilots        | coefficients |   |
                               v                v              |   |
                         +-----------+   +--------------+      |   |
                         | dvr_track |-->| dvr_mimo_det |<-----+   |
                         +-----------+   +--------------+          |
                                                | soft symbols, SINR
                                                v
             +-----------+   +-----------+   +-------------+   +---------+
             | dvr_demap |-->| dvr_deint |-->| dvr_viterbi |-->| dvr_hdr |
             +-----------+   +-----------+   +-------------+   +---------+
                                                   |
                                                   v
             APB4 <-> +----------+          +-------------+   +------------+
                      | dvr_regs |          | dvr_payload |-->| dvr_outbuf |--> AXI4-Stream
             irq  <-- +----------+          +-------------+   +------------+
```

## Status

The whole receive path is wired into `dvr_rx` in both builds, from the front end through
acquisition, the FFT, channel estimation, MIMO detection, tracking and decoding to packet
control, the output buffer and the register block. One-stream packets decode bit-exact at
the top level with every MCS, both guards, in normal and narrow mode, with their records
matching the model. Packets with two to four streams decode at the top level in every mode
of `make latency`, in the beamformed, preemption and longest-packet scenarios, with the
exceptions listed under Known issues. The top-level tests run the model's waveforms through the transceiver,
host and APB models of `dv/lib` and compare every payload byte and every record field with
the model.

| part | state | checked by |
|---|---|---|
| specification (`doc/`) | air interface, microarchitecture, ports, registers, record, test plan, design review | reStructuredText parse; worked example against the model |
| reference model (`model/`) | transmitter, channel, receiver with preemption and signal loss, case writer | `model/tests` (pytest) |
| testbench library (`dv/lib`) | transceiver, host and APB models, scoreboard, harness, port checker | `xcvr`, `host`, `top_reset`, `top_e2e` |
| `dvr_rx` | every unit wired, header route, per-stream LLR split, NCO sum, slip index offset | `top_e2e`, `top_reset` |
| common blocks | RAM wrappers, FIFO, flush-aware tag queue, complex multiplier, CORDIC, reciprocal, reciprocal square root | `common_*` |
| `dvr_regs` | APB4 register map, snapshot, counters, interrupt | `regs`, `top_reset`, `top_e2e` |
| `dvr_fe` | strobe rule, DC removal with hold and rewind, saturation count, half-band decimator, NCO, slip | `fe` |
| `dvr_agc_det` | power, gain steps and saturation recovery, RSSI, delay-16 detection, plateau rules, re-arm rule, restart at every packet end, packet tail after an early close or a lost detection, preemption and loss monitors | `agc_det` |
| `dvr_sync` | coarse and fine CFO through one CORDIC, 1-bit matched filter boundary with first- and last-path rules, energy bound, acquisition timeout | `sync` |
| `dvr_fft_win` | window buffer, symbol timer, placement, exponent, slips, overrun, data-window events | `fft_win` |
| `dvr_fft` | radix-2^3 SDF pipeline, block scaling, overflow | `fft` |
| `dvr_fdbuf` | 8 slots per chain, ownership, three read ports, overrun | `fdbuf` |
| `dvr_chest` | legacy estimate, phase-aligned noise variance and SNR, cover removal, streamed smoothing by SNR, pilots first, legacy flag | `chest` |
| `dvr_track` | pilot phase and SCO ramp, second-order loop with its first data step from the MIMO epoch, NCO correction, slips | `track` |
| `dvr_mimo_prep`, `dvr_coef_store` | sorted MMSE QR and D^-2 M^H, rows per legacy or MIMO pass | `mimo` |
| `dvr_mimo_det` | FD-buffer reader, phase and ramp per symbol, ordered cancellation, SINR | `mimo` |
| `dvr_demap` | piecewise-linear LLRs scaled by SINR | `demap` |
| `dvr_deint` | three-buffer deinterleaver and depuncturer | `deint` |
| `dvr_viterbi` | 64-state decoder, register exchange, one step per cycle | `viterbi` |
| `dvr_hdr` | header CRC-8, fields, support check against the snapshot, symbol count | `hdr` |
| `dvr_payload` | stream merge, descrambler, CRC-32, byte packing | `payload` |
| `dvr_pkt_ctrl` | packet table, causes, watchdog, record assembly, flushes | `pkt_ctrl` |
| `dvr_outbuf` | 8 KiB buffer, record staging, truncation, AXI4-Stream | `outbuf` |

Measured figures, each from the bench or target named (`make test` runs the benches):

| figure | requirement | measured | bench or target |
|---|---|---|---|
| last sample to last payload byte, one to four streams, both guards, normal and narrow, short and 4,095-byte packets | at most 20 us (1,200 cycles) | 565 to 827 cycles (9.4 to 13.8 us); all 48 mode and length points of both builds decode bit-exact | `make latency` |
| payloads at 30 dB, one stream, every MCS, both guards, normal and narrow | bit-exact | bit-exact in every case run | `top_e2e.smoke`, `mcs`, `short_guard` |
| longest packet: four streams, MCS 7, short guard, 4,095 bytes at 30 dB | bit-exact within 20 us | bit-exact, 815 cycles (13.6 us) | `top_e2e.max_packet` |
| false triggers on 10 ms of noise | at most 5, each closed by a record | 0 in both builds | `top_targets.false_alarm` |
| packets detected at 3 dB SNR per chain, 50 ns Rayleigh multipath | at least 99% | 97.0% (large), 92.0% (small) of 600 each, as the model on the same captures (missed) | `make detect` |
| loss at +-200 kHz CFO and +-40 ppm SCO, 4,095-byte BPSK packets | at most 0.5 dB | 0.0 dB (large), 1.0 dB (small, one packet of three per point, missed) | `make offsets` |
| implementation loss at 10% PER, MCS 7, all streams | at most 1.0 dB from the model | not shown: the design reaches 10% PER 5 dB below the model, which has an error floor | `make impl_loss` |
| truncated packet after the host stalls past 8 KiB | flagged, next packet complete | flagged, next packet complete, counters agree | `top_e2e.stall_8k` |
| record SINR against the model, clipped at the row format's 36.1 dB | within 0.5 dB (2 codes) | within 2 codes in every passing case | `top_e2e` |
| FFT error, rms per burst | at most 2 LSB | 0.28 to 0.46 LSB, worst burst 0.57 LSB | `fft` |
| FFT latency, last sample in to last bin out | inside the 220-cycle window and FFT budget | 84 cycles | `fft` |
| window and FFT latency, stream-training and data windows | at most 220 cycles | 215 cycles | `fft_win` |
| front-end latency | at most 30 cycles | 11 cycles (20 in narrow mode) | `fe` |
| tracker latency, symbol in FD buffer to phase and ramp out | at most 64 cycles | 54 cycles | `track` |
| detector latency, complete slot with its phase to first soft symbol | at most 24 cycles | 20 cycles (21 to 23 with stalls) | `mimo` |
| detector SINR against the model, well-conditioned channels | within 0.5 dB | 0.008 dB (4x4), 0.017 dB (2x2) | `mimo` |
| prep input rate | one subcarrier per 2 x N_ss cycles | exactly 2 x N_ss | `mimo` |
| detector output rate with four streams | 192 cycles per symbol | 192 | `mimo` |
| fine boundary against the true T1 start, 50 ns multipath at 10 and 30 dB | within the unit's documented window | inside it in every `sync` case | `sync` |
| channel matrix cadence into prep | one subcarrier per 2 x N_ss cycles | exactly 2, 4, 6, 8 cycles for 1 to 4 streams | `chest` |
| Viterbi final traceback | at most 150 cycles | 69 cycles (depth 64), 101 (depth 96) | `viterbi` |
| Viterbi input stalls at one step per cycle, 10,000 steps | none | none at rates 1/2, 2/3, 3/4 | `viterbi` |
| mutants killed or proved equivalent | every row, or at most two listed | 31 of 40 killed, 8 proved equivalent, 1 waived (`M032`) | `make mutants`, `make equiv` |
| setup slack at the slow corner, every unit at large-build parameters | no negative slack at 60 MHz | 3.21 ns worst (`dvr_sync`) | `make synth SYN_TOPS=units` |

## Build and test

The test command, which CI runs after installing SciPy and pytest:

```
make lint test elab mutants equiv
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds and on every unit, one check per build and unit in parallel (`CHECK_JOBS`), each logged under `build/lint` |
| `make test` | every testbench under `dv/tb` on fixed seeds with assertions on, the top-level scenarios of `top_e2e` and the short target cases of `top_targets` in both builds, and the model's pytest suite; ends with `N passed, N failed` |
| `make elab` | Yosys (`read_slang`) on both builds and every unit in parallel, failing on any latch, combinational loop, undriven or multiply driven net, logs under `build/elab` |
| `make mutants` | applies every row of `dv/mutants/mutants.tsv` (deliberate test bugs) to a copy of the tree and runs the bench case named in the row, which must fail |
| `make equiv` | proves by induction with SymbiYosys that each surviving mutant in `EQUIV_IDS` is equivalent to the original RTL; ends with `N passed, N failed` |
| `make latency` | last sample to last payload byte for one to four streams, both guards, normal and narrow mode, short and 4,095-byte packets, printed against 20 us (outside CI) |
| `make sweep` | the long top-level sweep over MCS, guards, modes and lengths (outside CI) |
| `make detect`, `make offsets`, `make impl_loss` | the detection, offset-tolerance and implementation-loss targets with their packet counts (`DETECT_PACKETS`, `OFFSET_PACKETS`, `IMPL_PACKETS`), printed against the requirement (outside CI) |
| `make synth` | OpenROAD synthesis in IHP SG13G2 and OpenSTA timing at the slow and fast corners, of both builds or, with `SYN_TOPS=units`, of every unit (outside CI; needs `FLOW_HOME` and `PDK_ROOT`) |
| `make regs` | regenerates `sw/dvr_regs.h` and the register tables from `sw/gen_regs.py` |

One test or a group of tests runs with `python3 dv/run_tests.py NAME...`, where a name
is matched as a prefix. Logs go to `build/tests/<case>/log.txt`.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, Verible,
the OpenROAD flow with the `ihp-sg13g2` platform, Python 3.11 with NumPy, SciPy and pytest.

## Synthesis

Each unit at its large-build parameters, from `make synth SYN_TOPS=units`, run by hand and not
in CI. The `dvr_chest` and QR step rows come from the current flow, in which every module keeps
its hierarchy and multipliers are Booth-mapped. The other rows come from the earlier flat
flow, whose multipliers take about a quarter more area, and the `dvr_chest` row predates
the removal of its smoothing's mean multiply and one multiply per rotation. About half the cells are buffers that
ABC leaves before placement, and every hold miss is at an SRAM macro pin, which is left to the
hold repair after clock tree synthesis. The whole builds have not finished synthesis yet (see
Known issues).

| unit | instances in the large build | cells | area (mm²) | SRAM macros | worst setup slack, slow (ns) | worst hold slack, fast (ns) |
|---|---|---|---|---|---|---|
| `dvr_fe` | 1 | 171,741 | 1.64 | none | 9.90 | 0.10 |
| `dvr_agc_det` | 1 | 132,175 | 1.96 | 2 x 2P 256x32, 5 x 2P 64x32 | 6.14 | -0.22 |
| `dvr_sync` | 1 | 190,815 | 2.18 | 3 x 2P 64x32 | 3.21 | -0.15 |
| `dvr_fft_win` | 1 | 23,636 | 0.69 | 4 x 2P 256x32 | 9.37 | -0.25 |
| `dvr_fft` | 2 | 49,678 | 0.60 | none | 9.78 | 0.10 |
| `dvr_fdbuf` | 1 | 6,247 | 0.69 | 4 x 2P 512x32 | 9.39 | -0.24 |
| `dvr_chest` | 1 | 520,629 | 5.62 | none | 6.10 | 0.10 |
| `dvr_track` | 1 | 225,639 | 2.27 | none | 8.98 | 0.10 |
| `dvr_mimo_prep`, one QR step | 4 | 523,132 | 6.73 | 28 x 2P 64x32 | 6.04 | -0.22 |
| `dvr_mimo_prep`, row stage | 1 | 190,446 | 1.91 | none | 9.35 | 0.10 |
| `dvr_coef_store` | 1 | 3,156 | 0.93 | 9 x 2P 256x32 | 10.90 | -0.24 |
| `dvr_mimo_det` | 1 | 236,881 | 2.38 | none | 7.38 | 0.10 |
| `dvr_demap` | 1 | 20,756 | 0.20 | none | 8.72 | 0.10 |
| `dvr_deint` | 4 | 28,735 | 0.44 | none | 9.45 | 0.10 |
| `dvr_viterbi` | 4 | 101,797 | 1.54 | none | 8.98 | 0.10 |
| `dvr_hdr` | 1 | 1,170 | 0.02 | none | 11.74 | 0.10 |
| `dvr_payload` | 1 | 3,225 | 0.04 | none | 8.75 | 0.10 |
| `dvr_pkt_ctrl` | 1 | 10,954 | 0.17 | none | 8.59 | 0.10 |
| `dvr_outbuf` | 1 | 8,568 | 1.08 | 6 x 2P 1024x16 | 8.82 | -0.14 |
| `dvr_regs` | 1 | 6,298 | 0.09 | none | 8.41 | 0.10 |

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file, with `dvr_large.f` and `dvr_small.f` |
| `dv/` | testbenches (`dv/tb`, each generating its inputs into the build folder), bound checkers (`dv/chk`), testbench library (`dv/lib`), mutant table and scripts (`dv/mutants`) |
| `model/` | the floating-point reference model (`dvr_model`) and its tests |
| `doc/` | the specification in reStructuredText, `doc/interface.rst` for ports and registers |
| `sw/` | the register header for software and its generator |
| `syn/` | the OpenROAD flow configuration, SDC, timing script and report script of `make synth` |

## Known issues

Each line names a failing test, a surviving mutant, a missed target or a missing feature,
and why. Tests and mutants listed by name still run in `make test` and `make mutants`, and
their failure is reported but does not fail the run.

Failing top-level tests (`top_e2e`, both builds where named):
- `top_e2e.order_large`: the weak packet's acquisition-timeout record carries a coarse CFO of 3,248 where the model gives -297, against the 2 kHz the test plan allows.
- `top_e2e.order_small`: as `top_e2e.order_large`, -6,144 where the model gives -2,008.
- `top_e2e.false_trigger_drain_small`: the false trigger closes with cause 1 where the model gives cause 5, the weak packet's coarse CFO differs as in `top_e2e.order_large`, and the SCO of the first packet is 52 where the model gives 16.
- `top_e2e.latency_large`: the four-stream short-guard packet of 4,095 bytes at 40 dB has one wrong payload byte and fails its CRC. Its T1 window lies 4 samples ahead of T1.
- `top_e2e.cover_cancel_large`: the record SINR of the 2- and 4-stream packets is up to 7 dB above the model's and their SCO differs by more than 2 ppm, and the 4-stream MCS 4 packet fails its payload CRC, which the model decodes.
- `top_e2e.cover_cancel_small`: the record SINR is up to 11 dB above the model's and the SCO is 55 units (3.3 ppm) away.
- `top_e2e.signal_loss_large`: in narrow mode the signal-loss record (cause 5) carries 472 bytes where only the 432 bytes sent before the signal vanished are allowed, and its CFO and SCO differ from the model's, whose own figures are driven by the noise after the loss.
- `top_e2e.signal_loss_small`: as `top_e2e.signal_loss_large`, and the last of the 396 bytes of the MCS 3 packet is wrong (0x85 for 0x05).
- `top_e2e.slip_large`: at -40 ppm the record SINR of both packets is 1.5 and 2.5 dB below the model's, and at +200 kHz and -40 ppm the SCO is -623 where the model gives -666 (true -671). Payloads are exact.
- `top_e2e.slip_small`: at -40 ppm and -200 kHz the record SINR is 0.75 dB below the model's (119 against 122).
- `top_e2e.stray_large`: the SCO of three 3 dB packets differs from the model's by 3 to 17 ppm.
- `top_e2e.stray_small`: seed 2 closes with an acquisition timeout where the model decodes the header (and fails the payload CRC), and the SCO of three 3 dB packets differs by more than 2 ppm.

In the signal-loss cases the design goes on decoding noise for a few symbols after the
signal vanishes, until its loss monitor fires, and delivers more of those bytes than the
model allows. The cause has not been looked into.

The weak packets' coarse CFO comes from different spans of delay-16 products. The model sums
the 128 products before its falling edge. The design keeps the sum from before the gain
change at detection, which was measured 30 dB lower and so carries almost no weight, and its
estimate rests on about 55 products after the gain change. At 8 dB a shift of a few sets
moves the estimate by 1 to 2 kHz, so this is estimation noise and not a bias. The test plan
gives no separate tolerance for a record that carries the coarse estimate alone.

The cover, stray and latency failures come from the T1 window. The model places it 3 samples
before its last significant matched-filter output, the design 4 samples before its last
significant pair of outputs, as the microarchitecture gives, so their windows differ by a
sample or two. On the cover channel the model's later window takes in part of the next
symbol, which costs it SINR. At 3 dB the SCO of a packet of 30 or so symbols moves by 100 to
300 units (6 to 18 ppm) for a 1-sample shift of the window. With four transmit antennas and
the 8-sample short guard, the design's earlier window lets in enough of the previous symbol to
break 64-QAM at the weak band-edge subcarriers, while the model's decodes. A rule of 3
samples for a spread of 6 fixes that packet but breaks five `sync` cases, so it is not in.

In `top_e2e.false_trigger_drain_small` the model is the side that departs. It accepts a fine
boundary on a single peak of its matched filter, which noise after a short training passes,
and then closes the packet on signal loss. The design applies the 8-position energy bound that
the microarchitecture gives, finds no boundary and closes on the acquisition timeout, as the
microarchitecture's list of causes requires.

Failing unit test:
- `sync.small_stray`: with two chains at 3 dB, stray-trigger seed 10 times out because the 8-position matched-filter energy stays under its bound.

Missed targets, measured by the target named (outside CI unless named as a test):
- Detection at 3 dB SNR per chain: 582 of 600 packets (97.0%) in the large build and 552 of
  600 (92.0%) in the small build, against 99% (`make detect`). The model detects the same
  fraction on the same captures, and of the packets the design missed it detects one per
  build, so the miss lies in the detection rule at a 3 dB mean SNR in Rayleigh fading. The
  target's SNR was taken as the mean over the fading.
- Offset tolerance in the small build: 1.0 dB at +-200 kHz and +-40 ppm, against 0.5 dB
  (`make offsets`, 3 packets per point). The loss is one packet of three at 8 dB, which the
  model also loses, and is not significant at this packet count. The large build shows no loss.
- Implementation loss is not shown. The design reaches 10% PER at 34.8 dB (large) and 33.5 dB
  (small), the model only at 40.2 dB and 38.5 dB (`make impl_loss`, 400 packets per point),
  because the model has an error floor with several 64-QAM streams (PER 0.05 and 0.03 at 45
  dB, with a good header, a failed CRC-32 and SCO estimates far from the true offset). The
  comparison cannot show the 1.0 dB limit until that floor is removed.
- Synthesis of the whole builds (`make synth`) has not finished. With every module kept it
  reaches ABC after 1 h 30 min, and ABC had mapped 114 of 453 modules when it was stopped at
  1 h 51 min. Summed over the units, the large build is about 4.47 million cells and 57.9 mm2.
  Hold slack is negative at the fast corner at every SRAM macro input (down to -0.25 ns) until
  the hold repair after clock tree synthesis.
- `make coverage`, `make formal` and `make pnr` do not exist yet.

Missed budgets, measured by the bench named:
- `dvr_fft_win` meets 220 cycles for stream-training and data windows (215), but T1 and T2
  take 374 cycles (494 in narrow mode) because they cannot start before the fine boundary,
  and windows queued behind a late header result take up to 381 cycles (`fft_win`).
- A detection later than 150 samples into the short training closes with an acquisition
  timeout (`sync` late cases).

Model:
- The model's four-stream 64-QAM round trips at 30 dB in 50 ns Rayleigh fading fail in 4
  of the 212 round-trip cases (basic mode, MCS 6 and 7), kept as strict expected failures in
  `model/tests/test_roundtrip.py`. At 50 dB all decode. The requirement of bit-exact
  payloads at 30 dB is therefore not shown for four streams at MCS 6 and 7.
- The model's post-detection SINR is about 2 to 4 dB optimistic at every SNR against the
  true channel, from channel-estimation error. The design computes it the same way, so the
  record comparison is not affected.
- Stray trigger at 3 dB: the model decodes 22 of 23 seeds with four chains and 20 of 22 with
  two. Seeds 7 (four chains), 9 and 2 (two chains) are lost, in the model and the design, for
  lack of a qualifying plateau in their own short training.
- The model's T1 window rule differs from the design's, as described under the failing tests.
- The model accepts a fine boundary on one matched-filter peak, where the microarchitecture
  gives the 8-position energy bound.

Surviving mutants (deliberate test bugs in `dv/mutants/mutants.tsv`):
- `M032`: waived in the table. The mutant selects a bit beyond the 2-bit index, which slang
  rejects. Verilator writes the same entry and a four-state simulator would drop the write,
  so it can be neither killed nor proved.
- `M005`, `M034` and `M037` are proved equivalent for the small build's parameters only.

Other weaknesses:
- Verilator is two-state, so the checkers' unknown-value assertions cannot fire; a missing
  reset is found only through the random initial state.
- Counter saturation at 2^32 is proved by k-induction in a SymbiYosys run in `dv/tb/regs`, which
  CI does not run, and is not simulated.
- After a slip insert the front end emits the repeated sample set one cycle after the
  original. The window unit takes it, and the sync unit counts it but keeps it out of its
  correlators, which need three cycles per set.
- The signal-loss monitor counts from the detection, not from the fine boundary as the
  microarchitecture gives. Packet control ignores a loss pulse before the boundary, but such a
  pulse is then used up, and a loss can close a packet earlier than the specified count. Found
  by reading the design; no test shows it yet.
- `make latency` fails in the large build on one record field: the 3-stream, long-guard,
  narrow-mode packet of 4,095 bytes reports an SCO of 37 where the model gives -3, 4 units
  past the 2 ppm allowed. Its payload and latency are right.
- The DC estimates learn only while the gain sits at the search gain. A continuous strong
  interferer that keeps the gain stepped down would therefore freeze them.
- The tail that follows a lost detection is exercised only by `top_e2e.stall_full_large`,
  because the `agc_det` bench never withholds record space.
- The short detection case of the small build (`top_targets.detect_small`) passes at its
  limit, 19 of 20 packets.
- `make sweep` has not been run since the DC-estimate and tracking fixes. Before them it
  matched the model in 100 of its 128 large-build cases and 93 of the 128 small-build ones.
- With two-stream short packets the design's SCO can still lie more than 2 ppm from the
  model's (3 of 28 random draws, worst 2.7 ppm, none in the suite). Put on the design's T1
  window, the model agrees within 2 ppm in all 28.
- Most of the area is in parallel multipliers: the four QR steps hold about two thirds of the
  design's partial-product bits, and the chest's smoothing about 346,000 of its cells.
