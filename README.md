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
the top level with every MCS, both guards, in normal and narrow mode on both phases of the
half-band decimator, with their records matching the model but for one SCO listed under Known
issues. Packets with two to four streams decode at the top level in every MCS,
in the beamformed, preemption and longest-packet scenarios, with the exceptions listed
under Known issues. The top-level tests run the model's waveforms through the transceiver,
host and APB models of `dv/lib` and compare every record field with the model, and every
payload byte wherever the model's payload CRC passes.

Every datapath is sized to the rate it serves. The front end, the AGC and detection,
acquisition, the channel estimator, the tracker and the detector share their multipliers
across chains, phases or cycles, and the prep runs the QR steps of successive subcarriers on
one shared datapath (one reciprocal square root, one pivot scaler, two product lanes) on a
fixed plan within the 2 x N_ss cycle frame, bit-exact with the earlier step stages. Both
builds go through synthesis whole, and the large build comes to 1.49 million cells with the
buffers of timing and 23.7 mm² with its macros as synthesized, with no negative setup slack
(see Synthesis).

| part | state | checked by |
|---|---|---|
| specification (`doc/`) | air interface, microarchitecture, ports, registers, record, test plan, design review | reStructuredText parse; worked example against the model |
| reference model (`model/`) | transmitter, channel (with a multipath draw that holds the SNR on every chain, and paired noise for offset runs), receiver with preemption and signal loss, LLRs saturated at the 5-bit limit, case writer | `model/tests` (pytest) |
| testbench library (`dv/lib`) | transceiver, host and APB models, scoreboard, harness with the test plan's cover points, port checker | `xcvr`, `host`, `top_reset`, `top_e2e` |
| `dvr_rx` | every unit wired, header route, per-stream LLR split, NCO sum, slip index offset | `top_e2e`, `top_reset` |
| common blocks | RAM wrappers, FIFO, flush-aware tag queue, complex multiplier, CORDIC, reciprocal, reciprocal square root | `common_*`, `make formal` (tag queue) |
| `dvr_regs` | APB4 register map, snapshot, counters, interrupt | `regs`, `top_reset`, `top_e2e`, `make formal` |
| `dvr_fe` | strobe rule, DC removal with hold, rewind and relearn at a gain change, saturation count and the AGC's clip flag from the captured codes in both modes, half-band decimator, NCO from octant tables with a one-time phase jump, derotation shared by two chains per multiplier, slip | `fe` |
| `dvr_agc_det` | power, gain steps and saturation recovery, a held gain under a continuous signal that clips at the search gain, RSSI, delay-16 detection with products shared by two chains, plateau rules, re-arm rule, on-air state in step with packet control through a detection in flight, restart at every packet end, coarse boundary of a falling edge hidden by the refill, packet tail, the tail of a lost detection to the end of its packet, preemption monitor, loss monitor from the packet's own fine boundary | `agc_det`, `make formal` |
| `dvr_sync` | NCO at 0 from each detection, then early estimates from the running coarse sum, coarse and fine CFO through one CORDIC, fine sum at one frequency, fine correction held to header symbol 1's guard with a phase jump, fine-correlation products shared by two chains, 1-bit matched filter boundary with first- and last-path rules, energy bound, acquisition timeout | `sync` |
| `dvr_fft_win` | window buffer, symbol timer, placement, exponent, slips, overrun, data-window events | `fft_win` |
| `dvr_fft` | radix-2^3 SDF pipeline, block scaling, overflow | `fft` |
| `dvr_fdbuf` | 8 slots per chain, ownership, three read ports with a priority read for the chest, overrun, bursts of disabled chains and of flushed tags dropped | `fdbuf`, `make formal` |
| `dvr_chest` | legacy estimate, phase-aligned noise variance and SNR, cover removal, row-serial smoothing by SNR on one bank of three multipliers per chain, pilots first, legacy flag | `chest` |
| `dvr_track` | pilot phase and SCO ramp on one complex multiplier, one shared multiplier and one reciprocal, second-order loop with its first data step from the MIMO epoch, header symbol 0 predicted at the coarse frequency, NCO correction, slips, record figures held while the power may be lost | `track` |
| `dvr_mimo_prep`, `dvr_coef_store` | sorted MMSE QR and D^-2 M^H sized from `NUM_CHAINS` and `NUM_STREAMS`, QR steps of successive subcarriers on one shared datapath by a generated frame plan, drain on a stream-count or mode change, legacy flag with every subcarrier, row count restarted at every pass | `mimo` |
| `dvr_mimo_det` | FD-buffer reader, phase and ramp per symbol, ordered cancellation, SINR, shared cancellation scalers | `mimo` |
| `dvr_demap` | piecewise-linear LLRs scaled by SINR, flushed tags dropped from every stage | `demap` |
| `dvr_deint` | three-buffer deinterleaver and depuncturer | `deint`, `make formal` |
| `dvr_viterbi` | 64-state decoder, register exchange, one step per cycle | `viterbi` |
| `dvr_hdr` | header CRC-8, fields, support check against the snapshot, symbol count | `hdr` |
| `dvr_payload` | stream merge, descrambler, CRC-32, byte packing | `payload` |
| `dvr_pkt_ctrl` | packet table, causes, watchdog, record assembly, flushes | `pkt_ctrl`, `make formal` |
| `dvr_outbuf` | 8 KiB buffer, record staging, truncation, AXI4-Stream | `outbuf`, `make formal` |

Measured figures, each from the bench or target named (`make test` runs the benches):

| figure | requirement | measured | bench or target |
|---|---|---|---|
| last sample to last payload byte, one to four streams, both guards, normal and narrow (on both half-band phases), short and 4,095-byte packets | at most 20 us (1,200 cycles) | 598 to 868 cycles (10.0 to 14.5 us) with the 96-step Viterbi window, every point within 20 us, and both builds pass every payload and record field | `make latency` |
| payloads at 30 dB, one stream, every MCS, both guards, normal and narrow | bit-exact | bit-exact in every case run | `top_e2e.smoke`, `mcs`, `short_guard` |
| payloads, every MCS with two to four streams at 40 dB | bit-exact | bit-exact in every case run, every record field within its tolerance in both builds | `top_e2e.mcs_streams` |
| longest packet: four streams, MCS 7, short guard, 4,095 bytes at 30 dB | bit-exact within 20 us | bit-exact, 856 cycles (14.3 us) with the 96-step Viterbi window | `top_e2e.max_packet` |
| false triggers on 10 ms of noise | at most 5, each closed by a record | 0 in both builds | `top_targets.false_alarm` |
| packets detected at 3 dB SNR on every chain, 50 ns multipath drawn per packet | at least 99% | 100 of 100 in each build | `top_targets.detect` |
| the same with 1,000 packets per build, and on Rayleigh draws with a 3 dB mean as information | at least 99% | 1,000 of 1,000 in each build (one-sided 95% bound 99.7%), no record outside a packet. As information, on Rayleigh draws 951 of 1,000 (large) and 907 (small), where the model detects 952 and 907 of the same captures | `make detect` |
| loss at each combination of +-200 kHz CFO and +-40 ppm SCO, one stream, 4,095-byte BPSK rate 1/2 packets, 50 ns multipath, paired draws, both builds | at most 0.5 dB | not measured yet, run in part only (1,008 packets), small build on multipath, on the tree as it stood before the front-end, acquisition, chest and prep changes of the last commits, so `make offsets` on this tree starts afresh. The scans of all five settings are done. +200 kHz with +40 ppm has 12, 3 and 3 errors in 100 packets at 6, 7 and 8 dB (10% PER at 6.13 dB), +200 kHz with -40 ppm 12, 2 and 1 (6.10 dB), and -200 kHz with -40 ppm 10, 4 and 2, which needs a point at 5 dB. Zero offsets, which every loss needs, have 44 of the 100 packets at 7 dB (2 errors), -200 kHz with +40 ppm no full point, and the large build has not been run (see Known issues). As information, an earlier reduced run on AWGN (small build, 39 paired packets per point at 1, 2 and 3 dB) put zero offsets at 10% PER at 2.15 dB and the four combinations -0.13 to 0.09 dB from it | `make offsets`, counts in `dv/tb/top_targets/offsets_results.tsv` |
| implementation loss at 10% PER, MCS 7, all streams | at most 1.0 dB from the model | large build -0.07 dB (34.23 dB against the model's 34.30 dB), small build 0.39 dB (32.93 dB against 32.54 dB), 400 packets per point at 30 to 40 dB (large) and 26 to 36 dB (small) in 2 dB steps, 4,800 packets in all. With a few packets more or less per point a crossing moves by tenths of a dB. Before the 96-step Viterbi window the small build lost 1.02 dB | `make impl_loss` |
| truncated packet after the host stalls past 8 KiB | flagged, next packet complete | flagged, next packet complete, counters agree | `top_e2e.stall_8k` |
| record SINR against the model, clipped at the row format's 36.1 dB | within 0.5 dB (2 codes) | within 2 codes in every passing case | `top_e2e` |
| record SINR and SCO against the model, 12 short packets per stream count at 30 to 40 dB with the clock offset spread over +-40 ppm | SINR within 2 codes, SCO within the tolerance of the test plan | every field matches in both builds; the 2-stream MCS 7 packet at 39 dB that a 64-step Viterbi window lost decodes | `top_e2e.sco_part`, `sco_draw` |
| FFT error, rms per burst | at most 2 LSB | 0.28 to 0.46 LSB, worst burst 0.57 LSB | `fft` |
| FFT latency, last sample in to last bin out | inside the 220-cycle window and FFT budget | 84 cycles | `fft` |
| window and FFT latency, stream-training and data windows | at most 220 cycles | 215 cycles | `fft_win` |
| front-end latency | at most 30 cycles | 11 cycles (20 in narrow mode) | `fe` |
| chest latency, last training slot to the 4th pilot | at most 32 cycles, 96 with smoothing | 22, or 92 with the five-tap kernel | `chest` |
| tracker latency, symbol in FD buffer to phase and ramp out | at most 64 cycles | 60 cycles, at most 63 with FD-buffer arbitration | `track` |
| detector latency, complete slot with its phase to first soft symbol | at most 24 cycles | 20 cycles (21 to 24 with stalls and flushes) | `mimo` |
| detector SINR against the model, well-conditioned channels | within 0.5 dB | 0.008 dB (4x4), 0.017 dB (2x2) | `mimo` |
| prep's SINR loss against the floating-point prep, 50 ns multipath at 25 to 35 dB, both builds and modes | within the prep's 0.1 dB share of the 1.0 dB implementation-loss budget | at most 0.001 dB mean and 0.005 dB 99th percentile at today's widths, with the integer model bit-exact on all 28 `mimo` cases; narrower widths are proposed in the Microarchitecture page | `make quant` |
| prep input rate | one subcarrier per 2 x N_ss cycles | exactly 2 x N_ss | `mimo` |
| detector output rate with four streams | 192 cycles per symbol | 192 | `mimo` |
| fine boundary against the true T1 start, 50 ns multipath at 10 and 30 dB | within the unit's documented window | inside it in every `sync` case | `sync` |
| channel matrix cadence into prep | one subcarrier per 2 x N_ss cycles | exactly 2, 4, 6, 8 cycles for 1 to 4 streams | `chest` |
| Viterbi final traceback | at most 150 cycles | 101 cycles with the design's 96-step window, 69 with 64 steps | `viterbi` |
| Viterbi input stalls at one step per cycle, 10,000 steps | none | none at rates 1/2, 2/3, 3/4 | `viterbi` |
| line and branch coverage per unit and over the design, both builds | at least 90% each | design 98.3% of lines and 97.8% of branches (large), 98.3% and 97.5% (small); every unit at or above 90% but `dvr_rx` lines (88.5%), listed below | `make coverage` |
| test plan cover points | each hit at least once, counted over the `top_e2e` scenarios | all hit but the ones listed under Known issues | `make coverage` |
| formal proofs on small instances | every listed property proved | 10 proofs by k-induction and 9 cover tasks pass in `make formal`; `make formal_faults` caught 9 of 9 planted faults |  `make formal`, `make formal_faults` |
| mutants killed or proved equivalent | every row, or at most two waived | 52 of 64 killed, 11 proved equivalent, 1 waived (`M063`) in the last full run of both targets (`make mutants` 52 passed, `make equiv` 11 passed, `M005`, `M034` and `M037` proved with both builds' parameters). `M032`, waived before, left the table when the chest's training records were sized by `NUM_STREAMS`, which removed its line, and the four rows of the removed QR step stage left it earlier. `M061` to `M072` were drawn last, `M068` killed by the RAM reset check added for it | `make mutants`, `make equiv` |
| size of the large build after synthesis | at most 2.0 million cells with buffers and 25 mm² with macros | 1,488,611 cells timed with buffers (1,378,442 synthesized), 23.66 mm² with 73 macros as synthesized and 25.20 mm² with the buffers of timing (see Known issues) | `make synth` |
| setup slack at 60 MHz, whole builds, slow and fast corners | no negative slack | 3.57 ns worst at the slow corner (large) and 4.42 ns (small), both in `dvr_chest`, with no register pair under 3 ns in either build; 9.28 and 9.33 ns at the fast corner | `make synth` |
## Build and test

The test command, which CI runs after installing SciPy and pytest:

```
make lint test elab coverage formal mutants equiv
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds and on every unit, one check per build and unit in parallel (`CHECK_JOBS`), each logged under `build/lint` |
| `make test` | every testbench under `dv/tb` on fixed seeds with assertions on, the top-level scenarios of `top_e2e` and the short target cases of `top_targets` in both builds, and the model's pytest suite; every bench is built with line and cover-point coverage and leaves its data in its case folder; ends with `N passed, N failed` |
| `make elab` | Yosys (`read_slang`) on both builds and every unit in parallel, failing on any latch, combinational loop, undriven or multiply driven net, logs under `build/elab` |
| `make coverage` | merges the line, branch and cover-point data that `make test` left, per build, and prints each unit's figures and every cover point's hits against 90%; fails on missing data, an unparsed line or a shortfall that is not listed under Known issues; exclusions with their reasons are in `dv/coverage/exclusions.txt` |
| `make formal` | SymbiYosys proofs by k-induction, with cover tasks, on small instances (`dv/formal`), induction depth in parentheses: packet control with record staging (4), its re-arm after an abort (4), its closure of every detection within 4,183 cycles (12), the output buffer (4), the tag queue (4), the FD buffer (4), the deinterleaver (6), the register block (2), counter saturation (4, no cover task) and the detector's re-arm rules (8); a failed, undecided or timed-out task fails; ends with `N passed, N failed` |
| `make formal_faults` | plants each proof's one-line fault from `dv/formal/faults.tsv` in a copy and runs its bounded task, which must fail (outside CI) |
| `make mutants` | applies every row of `dv/mutants/mutants.tsv` (deliberate test bugs) to a copy of the tree and runs the bench case named in the row, which must fail |
| `make equiv` | proves by induction with SymbiYosys that each surviving mutant in `EQUIV_IDS` is equivalent to the original RTL; ends with `N passed, N failed` |
| `make latency` | last sample to last payload byte for one to four streams, both guards, normal and narrow mode, short and 4,095-byte packets, printed against 20 us (outside CI) |
| `make sweep` | the long top-level sweep over MCS, guards, modes and lengths (outside CI) |
| `make quant` | runs the `mimo` cases, compares every coefficient row with the integer model of prep (`dv/tb/mimo/quant.py`) and prints the SINR loss of each word width against the floating-point prep (`QUANT_CHANNELS` channels per case, outside CI) |
| `make detect`, `make offsets`, `make impl_loss` | the detection, offset-tolerance and implementation-loss targets with their packet counts (`DETECT_PACKETS`, `OFFSET_PACKETS`, `IMPL_PACKETS`), printed against the requirement (outside CI); `make offsets` appends its counts to `dv/tb/top_targets/offsets_results.tsv` and resumes from them, and `OFFSET_FLAGS` picks builds and channels |
| `make synth` | synthesis in IHP SG13G2 with the OpenROAD flow's elaboration and one Yosys run per unique module (`SYN_JOBS` at a time, `SYN_REUSE=1` keeps unchanged modules), then OpenSTA timing at the slow and fast corners, of both builds or, with `SYN_TOPS=units`, of every unit (outside CI; needs `FLOW_HOME` and `PDK_ROOT`) |
| `make gate` | gate-level runs of the netlist that `make synth` wrote for `GATE_TOP` (the small build by default): the reset from an all-X state in Icarus, and the `viterbi` and `fft` bench cases on their units' netlists in Verilator; `GATE_STEPS=e2e` runs the `top_e2e` scenario `GATE_SCENARIO` on the whole netlist (outside CI; needs `PDK_ROOT`) |
| `make pnr` | layout of the units in `PNR_UNITS` (`dvr_outbuf` by default), one after another, with the OpenROAD flow from synthesis through detailed routing, fill and the final report, then their figures from `syn/pnr/report.py`; fails on a missing report, an unparsed line, an unrouted net, a router DRC violation or negative slack (outside CI; needs `FLOW_HOME` and `PDK_ROOT`) |
| `make regs` | regenerates `sw/dvr_regs.h` and the register tables from `sw/gen_regs.py` |

One test or a group of tests runs with `python3 dv/run_tests.py NAME...`, where a name
is matched as a prefix. Logs go to `build/tests/<case>/log.txt`.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, Verible,
the OpenROAD flow with the `ihp-sg13g2` platform, Python 3.11 with NumPy, SciPy and pytest.

## Synthesis

`make synth` takes both builds whole through the OpenROAD flow's elaboration and one Yosys
run per unique module, then times each netlist with OpenSTA at the slow and fast corners. It
runs by hand, not in CI. Every module keeps its hierarchy and multipliers are Booth-mapped.
The figures below come from one run of `make synth` with `SYN_JOBS=2`, one build after the
other, on an eight-core machine that other runs loaded heavily at the time (load average 25
to 60). The small build took 13 minutes of synthesis and 31 of timing, the large build 42
and 36. Both builds were synthesized once more on the final tree with `SYN_REUSE=1` (the
large build 25 minutes of synthesis and 29 of timing, the small one 13 and 13), and the two
rows below are from those runs, while the unit table is from the first run of the large
build, before the chest's shorter path and the noise variance's new format. "Timed" counts the netlist after
the timing step has removed ABC's few buffers and rebuffered for fanout, slew and
capacitance, and the area is that of the synthesized netlist. The worst hold miss of every unit is at an SRAM macro input, the units
without macros have none, and the misses are left to the hold repair after clock tree
synthesis.

| build | cells | without buffers | timed, with buffers | area (mm²) | flops | SRAM macros | multipliers | setup slack, slow / fast (ns) | hold slack, slow / fast (ns) |
|---|---|---|---|---|---|---|---|---|---|
| large | 1,378,442 | 1,375,560 | 1,488,611 | 23.66 | 148,185 | 73: 48 x 2P 64x32, 15 x 2P 256x32, 4 x 2P 512x32, 6 x 2P 1024x16 | 262 | 3.57 / 9.28 | -0.67 / -0.24 |
| small | 796,365 | 794,876 | 860,766 | 13.69 | 92,540 | 34: 17 x 2P 64x32, 9 x 2P 256x32, 2 x 2P 512x32, 6 x 2P 1024x16 | 146 | 4.42 / 9.33 | -0.67 / -0.24 |

The budget of the large build is 2.0 million cells with buffers and 25 mm² with its macros.
With the buffers that timing adds, the large build comes to 25.20 mm² (1.50 mm² of them
buffers) and the small one to 14.59 mm².
The 96-step Viterbi window takes each decoder from 54,182 cells, as synthesized with the
64-step window, to 69,663. The units of the large build from the same run are listed below,
with their multipliers and the share of cycles on which those work at the top rate (four
streams, MCS 7, short guard). Each unit page lists its multipliers one by one.

| unit | instances | cells, each | area, each (mm²) | SRAM macros, each | multipliers, each | busy at the top rate | worst setup slack, slow (ns) |
|---|---|---|---|---|---|---|---|
| `dvr_mimo_prep` | 1 | 393,625 | 7.25 | 40 x 2P 64x32 | 88 | two product lanes 6 of 8 cycles, pivot scaler every cycle, reciprocal square root 4 of 8; the input's sigma product 1 of 8 | 4.62 |
| `dvr_chest` | 1 | 116,269 | 1.40 | none | 12 | 6 of 8 cycles in the smoothing, every cycle in the sum pass | 1.19 |
| `dvr_mimo_det` | 1 | 102,006 | 1.31 | none | 46 | filter and rotation 89%, cancellation scalers 67%, decision-loop products 44%, phasor 22% | 7.93 |
| `dvr_sync` | 1 | 79,710 | 1.34 | 3 x 2P 64x32 | 17 | delay-64 products 2/3, once-per-set products 1/3 | 8.09 |
| `dvr_viterbi` | 4 | 69,663 | 0.83 | none | 0 | | 11.92 |
| `dvr_fe` | 1 | 66,336 | 0.84 | none | 24 | derotation 2/3, half-band idle in normal mode (5/6 in narrow mode) | 11.94 |
| `dvr_track` | 1 | 61,734 | 0.82 | none | 9 | under 2% each, sized by the 64-cycle latency, not the rate | 6.23 |
| `dvr_agc_det` | 1 | 43,188 | 1.12 | 2 x 2P 256x32, 5 x 2P 64x32 | 23 | delay products and powers 2/3, normalization squarer every cycle, once-per-set products 1/3 | 6.85 |
| `dvr_fft` | 2 | 32,518 | 0.43 | none | 4 | twiddle product 128 of 216 cycles per symbol | 9.98 |
| `dvr_deint` | 4 | 24,837 | 0.40 | none | 4 | small index products | 11.61 |
| `dvr_fft_win` | 1 | 16,879 | 0.63 | 4 x 2P 256x32 | 8 | level pass, 32 samples twice per packet | 11.00 |
| `dvr_demap` | 1 | 16,634 | 0.16 | none | 9 | every soft symbol, 89% | 10.60 |
| `dvr_pkt_ctrl` | 1 | 10,470 | 0.17 | none | 0 | | 8.70 |
| `dvr_outbuf` | 1 | 10,171 | 1.09 | 6 x 2P 1024x16 | 0 | | 8.86 |
| `dvr_regs` | 1 | 5,977 | 0.09 | none | 0 | | 10.95 |
| `dvr_fdbuf` | 1 | 5,169 | 0.68 | 4 x 2P 512x32 | 0 | | 9.70 |
| `dvr_payload` | 1 | 2,982 | 0.04 | none | 0 | | 12.39 |
| `dvr_coef_store` | 1 | 2,651 | 0.93 | 9 x 2P 256x32 | 0 | | 11.00 |
| `dvr_hdr` | 1 | 1,030 | 0.01 | none | 2 | once per header | 13.38 |

In the first run the worst setup path of both builds ran from the chest's training-exponent
shift through its smoothing rotator (1.19 ns), and in the large build the same shift also
started the chest's only other paths under 3 ns (2.40 ns, into the smoothing window). The
chest now stores its scaled estimate at the last read of a subcarrier, which takes the scaling
off those paths, and its own synthesis (`make synth SYN_TOPS=dvr_chest`) gives 3.91 ns where
it gave 1.18 ns. On the final tree the worst path of both builds runs from the chest's step
count into the smoothing rows, with 3.57 ns in the large build and 4.42 ns in the small one,
no register pair has less than 3 ns, and in the large build the prep follows with 4.57 ns.
The prep takes 40 of the large build's 73 macros, because its column and row stores are 64
words deep and up to 493 bits wide.

### Gate level

`make gate` takes the netlist that `make synth` wrote for one build (`GATE_TOP`, the small
build by default) and stops with a message if it is missing. The SRAM macros are simulated
with the functional view of the PDK's own Verilog models, read where the PDK keeps them.
Verilator cannot read the user primitives of the PDK's cell models, so for Verilator the
cells are modelled from the functions in the PDK's Liberty file (Yosys `read_liberty`). The
figures below are from the small build's netlist of the run above.

| step (`GATE_STEPS`) | simulator | what runs | result |
|---|---|---|---|
| `reset` | Icarus 13, PDK cell models, `-gno-specify` | the whole netlist from an all-X start (`dv/gate/tb_gate_reset.sv`): 8 cycles of reset, 200 idle cycles with random sample strobes, a read of `STATUS` and 200 more cycles. In every cycle after the first edge `m_axis_tvalid`, `pready`, `pslverr`, `irq` and `rf_gain` must be known, with `m_axis_tvalid` and `irq` low, `pready` equal to `rst_n` and `rf_gain` at 64 | passed: the outputs were unknown before the first edge, and the 409 checked cycles had no error; the build took 36 minutes and about 4.8 GB, the run 3 minutes |
| `unit:viterbi` | Verilator | every `viterbi` bench case that sets no parameter, on the netlist of `dvr_viterbi` | 9 of 9 cases passed, every decoded bit against the model, built in 5.9 minutes |
| `unit:fft` | Verilator | every `fft` bench case that sets no parameter, on the netlist of `dvr_fft` | 9 of 9 cases passed (against NumPy, as in `make test`), built in 3.4 minutes |
| `e2e` | Verilator | the `top_e2e` scenario `GATE_SCENARIO` (smoke) on the whole netlist, with the harness built with `DVR_GATE`, which leaves out its probes inside `dvr_rx` | not run to the end, see Known issues |

The interface has no separate gain strobe, so `rf_gain` is checked alone. The unit benches
keep their own drivers and checks and drop only the bound checkers, which look inside the
RTL. A unit wrapper that `dv/gate/run_gate.py` writes into the build folder gives the netlist
the unit's RTL ports.

## Place and route

`make pnr` lays out units one at a time with the stock OpenROAD flow in `FLOW_HOME`
(platform `ihp-sg13g2`), from synthesis through detailed routing, fill and the final
report, for example `make pnr PNR_UNITS="dvr_outbuf dvr_fdbuf"`. It runs by hand, not in
CI, on `PNR_JOBS` cores (2 by default). Every unit uses the one template `syn/pnr/config.mk`,
which takes the sources, SRAM macros and synthesis settings of `make synth` from
`syn/config.mk`, so a unit's netlist is the one `make synth` gives. A unit's parameters come
from `PNR_PARAMS_<unit>` in the Makefile (the large build's sizes) and any floorplan setting
of its own from `PNR_SETTINGS_<unit>`.

Every run is timed with the SDC of `make synth` at 60 MHz. Inputs arrive between 2 % and 20 %
of the period after the clock edge, and outputs must settle 20 % of the period before the
next edge and hold until that edge. There are no timing exceptions. Timing is repaired at the slow
(1.08 V, 125 °C) and fast (1.32 V, -40 °C) corners, and hold is repaired after clock tree
synthesis with a margin of 0.2 ns, which covers the SRAM macro inputs.

The floorplan differs from the flow's defaults in a few places:

- The core is sized for 50 % utilization with the macros counted, and sits 20 um inside the
  die to leave room for the power ring.
- `syn/pnr/macros.tcl` places the macros in two rows, along the lower and the upper core edge,
  with a 10 um placement blockage around each. Every pin of these macros is on one edge,
  so the lower row is mirrored and both rows face the logic between them. The unit's pins
  go on the left and right die edges. In an earlier run of `dvr_outbuf` the flow's own macro
  placer stacked the macros in columns with 40 um channels between them, which left no room
  for the pins' tie cells and wires, and global routing stopped with 2,967 overflows over
  the macros.
- `syn/pnr/pdn.tcl` is the platform's grid with Metal5 stripes (2 um wide, 20 um pitch) across
  every macro. They join the macros' Metal4 supply pins, `VDD!` and `VDDARRAY!` to VDD and
  `VSS!` to VSS, and reach the TopMetal1 stripes of the core grid.
- The floorplan's timing repair is replaced by removing synthesis buffers
  (`REMOVE_ABC_BUFFERS`). Resets and enables are still unbuffered there, and the repair
  sized gates against their wire-load delays for thousands of iterations without gain.
  Buffering is done after placement.

`syn/pnr/report.py` reads each unit's final report (`6_report.json` and its cell table), the last
violation count of the detailed router, checked against the router's DRC report, and the
file that `syn/pnr/final.tcl` writes from the flow's final-report hook, with the worst setup and
hold slack of each corner and the number of signal nets without a wire. It fails on a missing
file or section and on any line it cannot parse. Cells exclude fill cells and macros, and
the area includes the macros. The run time is the sum of the flow's step times.

| unit | parameters | result |
|---|---|---|
| `dvr_outbuf` | defaults of the large build (2,048-word ring, six 2P 1024x16 macros) | not finished. The first run was stopped in its second antenna repair after about 90 minutes, and a second run, continued from the global route, again reached zero detailed-routing violations and 17 antenna violations and was repairing them when it was stopped with the session. 15,746 cells after clock tree synthesis (1,530 of them hold buffers) and 1.15 mm² with the macros in a 2.16 mm² core (53 %). Worst slack over both corners after clock tree synthesis 6.28 ns setup and 0.20 ns hold. Global routing of 16,040 nets without overflow. The detailed router reached zero violations in its sixth iteration. The flow then found 17 antenna violations, repaired them and routed again to zero violations, found 3 more and was in its second antenna repair and routing pass when it was stopped, so fill and the final report with the per-corner slack have not run |

The other units have not been laid out yet. Their macro rows need floorplan settings of their
own: two 685 um macros of `dvr_fdbuf` side by side, or five 703 um macros of
`dvr_coef_store`, are wider than the square core that 50 % utilization gives, and
`syn/pnr/macros.tcl` stops on a row that does not fit.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file, with `dvr_large.f` and `dvr_small.f` |
| `dv/` | testbenches (`dv/tb`, each generating its inputs into the build folder), bound checkers (`dv/chk`), testbench library (`dv/lib`), mutant table and scripts (`dv/mutants`), proofs (`dv/formal`), coverage report and exclusions (`dv/coverage`) |
| `model/` | the floating-point reference model (`dvr_model`) and its tests |
| `doc/` | the specification in reStructuredText, `doc/interface.rst` for ports and registers |
| `sw/` | the register header for software and its generator |
| `syn/` | the OpenROAD flow configuration, SDC, per-module synthesis driver, timing script and report script of `make synth` |
| `syn/pnr/` | the layout configuration of `make pnr`, its macro placement, power grid, final-report hook and report script |

## Known issues

Each line names a failing test, a surviving mutant, a coverage shortfall, a missed target or a
missing feature, and why. Tests, mutants and coverage items listed by name still run in
`make test`, `make mutants` and `make coverage`, and their failure is reported but does not
fail the run.

Failing top-level tests (`top_e2e`, both builds where named):
- `top_e2e.saturation_narrow_small`: the narrow-mode packet 50 dB over the AGC target (+35 dBFS on chain 1 at the search gain) clips through three saturation steps and is detected late in its short training. It decodes, with every field as the model's but the SCO, which is -29 where the model gives 6 (tolerance 33). The model sees no clipping and has no search AGC, so it detects the packet early. With the first 100 or 110 sets of the short training replaced by noise, so that its own detection comes late, the model gives 14 and 37, so the record SCO of this 17-symbol packet follows where the detection falls. The same capture 50 dB weaker, taken without a step, gives 8 in the design.
- `top_e2e.saturation_offset_large`: with a static DC offset of up to 40 LSB on every rail on quiet air (noise of about 2 LSB rms), the detector takes a plateau on the offset 185 cycles after the receiver is enabled. The DC estimates start from 0 with a time constant of 128 sets, and a DC component correlates perfectly at delay 16. Each detection rewinds the estimates to a snapshot from before they had converged, so more false triggers follow around the later packets (cause 1 at gain 76, and cause 4 where a packet preempts one), while every packet itself decodes. An offset that moves with the gain from 0 at the search gain passes (`saturation_slope`). A fast start of the estimates as a running mean after every restart, with rewinds only to snapshots taken since that restart, was tried together with a detector that ignores the first 16 sets after the enable (the receiver's copy of the gain resets to 0 where the AGC's resets to 64, so the top level sees a gain change at the enable). Both changes were needed, and with them the case passed in both builds, but the narrow-mode case of `top_e2e.back_to_back_small`, which passes today, gave a false detection (cause 1 at gain 97) after its sixth packet. A packet there arrives 45 sets after a mode change, and a snapshot 32 sets after the change carries about 0.26 LSB rms of estimate noise, which on 1.45 LSB rms of noise is enough to correlate at delay 16. That change is not in the design.
- `top_e2e.saturation_offset_small`: as `top_e2e.saturation_offset_large`.
- `top_e2e.short_guard_second_large`: the `short_guard` sequence with every narrow-mode
  packet played on the second half-band phase. Its MCS 7 packet of 200 bytes reports an SCO of 44 where the model gives 8, because the design
  places T1 one set before the model. Its first path sits on a tie of the 1-bit matched
  filter: the output one position before the peak of 2,463 is 1,228 in the model and 1,250
  in the design, against a threshold of 1,231.5 (half the peak). The peak agrees exactly and
  the other outputs of the window within 22 counts, a few sign flips of the 1-bit filter's
  inputs between the model's floating-point samples and the design's 12-bit ones. With its
  boundary a set earlier the model gives 46. On the first phase, which `short_guard_large` plays,
  the model gives 43 and the tie does not arise.
- `top_e2e.sco_study_large`: (outside CI) a 4-stream MCS 7 packet at 31 dB fails its CRC-32 in the model and in the design, with different wrong bytes (byte 22 is 0x70 where the model gives 0x50). 31 dB lies below the large build's 10% PER point of MCS 7 with four streams (34.2 dB), and the wrong bytes of a failed packet follow each receiver's own noise. The record SCO follows the model (see the test plan), and every record SINR lies within 2 codes of the model.
- `top_e2e.sco_study_small`: (outside CI, not rerun since the model follows the front end's NCO phase) the 2-stream MCS 5 packet at 32 dB reported an SCO of -61 where the model gave 2, because the design places T1 one sample after the model. Its last path sits on a step of the path rules (in the model the pair after it is 696 against a threshold of 777), and the 1-bit filter makes that step depend on the constant phase of the derotated sets. On the model's samples turned by each of 32 phases the rule gives the model's boundary at 16 of them, the model's own among them, and the design's boundary at the other 16, where the model reports -58 and keeps its payload. A packet of three data symbols moves its record SCO by about 60 per sample of boundary. The 2-stream MCS 7 packet at 39 dB that failed its CRC-32 here is fixed (review row F15). The same draw (13) runs in `top_e2e.sco_part2_small`, which passes since the model turns its capture by the front end's NCO phase (review row V4).

Coverage shortfalls (`make coverage`):
- `coverage.dvr_rx`: lines 88.5% in both builds. The three missed lines are the return arms of `ltf_count` in `dvr_pkg`, which Verilator counts as 0 although every stream count runs (see Other weaknesses).
- `cover.records.cause.packet_timeout`: the top-level scenarios never hold a unit off past the watchdog, and the model does not predict the cause. The `pkt_ctrl` bench covers it.
- `cover.records.cause.disabled`: the top-level scenarios never clear `CTRL.ENABLE` in the middle of a packet, and the model does not predict the cause. The `pkt_ctrl` bench covers it.
- `cover.records.cause.internal`: since disabled chains take no FD-buffer slots and the late bursts of a flushed tag take none either, no top-level scenario ends a packet because an FD slot was not free, in either build. The `fdbuf` bench (overrun cases) and the `pkt_ctrl` bench cover the cause.
- `cover.staging.in_flight.packets[2]`: no top-level sequence keeps more than two packets in flight, because a record enters the buffer at most 1,200 cycles after its packet leaves the air. The `pkt_ctrl` and `outbuf` benches cover three and four.
- `cover.staging.in_flight.packets[3]`: as `cover.staging.in_flight.packets[2]`.
- `cover.staging.waiting.records[1]`: for the same reason no more than one record waits in staging at the top level.
- `cover.staging.waiting.records[2]`: as `cover.staging.waiting.records[1]`.
- `cover.staging.waiting.records[3]`: as `cover.staging.waiting.records[1]`.

Missed targets and unfinished work, measured by the target named (outside CI unless named as
a test):
- The large build's timed netlist, with the 113,051 buffers that the timing step adds for
  fanout, slew and capacitance before placement, comes to 25.20 mm² with its macros, 0.20 mm²
  over the 25 mm² budget (`make synth`). The synthesized netlist is 23.66 mm², and the
  1,488,611 timed cells are within the 2.0 million.
- `make gate` has not run `top_e2e` on a whole netlist (`GATE_STEPS=e2e`). On the shared
  machine, Verilator's lint of the small build's netlist alone held 6.6 GB and had not
  finished when it was stopped after 19 minutes (7.5 CPU minutes), and a Yosys flattening of
  that netlist had reached 11 GB when it was stopped, which left no room beside the timing
  run of the large build. The `viterbi` and `fft` benches run on their units' netlists
  instead, and the reset from X runs on the whole netlist in Icarus.
- Hold slack is negative at SRAM macro inputs in both builds (-0.67 ns at the slow corner,
  -0.24 ns at the fast one, `make synth`), left to the hold repair after clock tree synthesis.
  `dvr_mimo_prep_qr` has about 660 lines of logic, a little over the 600 at which a module
  is split.
- The prep's word widths have been studied against the implementation-loss budget
  (`make quant`, Microarchitecture page under Prep word widths) but not changed yet. One
  fraction bit of the entries and norms and one exponent bit can go, which saves about 3,700
  cells of the prep's 393,000 in its synthesis alone, and the mantissa only with a looser
  near-singular rule in the `mimo` bench.
- Offset tolerance (`make offsets`) has been run in part only, and no loss figure exists yet.
  The run is on 50 ns multipath, the small build first and then the large one. Each of the
  five settings gets a scan of 8 packets per point and then 100 packets at three points 1 dB
  apart around the scan's crossing, about 1,650 packets per build. That is about 10
  core-hours in the small build at the 21 s per packet of the first simulations (43 s while
  the machine was heavily loaded) and about 18 in the large one at the 40 s per packet
  expected. So far 252 simulations of 4 packets have run, all in the small build, on the tree
  as it stood before the last commits changed the front end, acquisition, chest and prep. The
  results file keys every row by a digest of the sources, so `make offsets` on this tree
  reuses none of them and starts afresh. Those rows cover the scans, the full points of both
  +200 kHz settings and of -200 kHz with -40 ppm (see the results table), and 44 packets of
  zero offsets at 7 dB. The scan put the full points of zero offsets at 7, 8 and 9 dB, above
  the 6.1 dB at which both +200 kHz settings reach 10% PER, so the run adds a point at 6 dB
  if zero offsets show at most 10% PER at 7 dB. The AWGN figures of the earlier reduced run
  are information only.
- `make pnr` has not yet taken a unit through to the end. The run of `dvr_outbuf` with the
  two-row macro floorplan reached detailed routing with every net globally routed without
  overflow and positive setup and hold slack after clock tree synthesis, and twice reached
  zero detailed-routing violations, but each run was stopped in the antenna repairs that
  follow, about 10 minutes of pin access per routing pass on the loaded machine (see Place
  and route). The other units have not been run.
- `make impl_loss` and `make detect` have not been run since the last commits changed the
  front end, acquisition, the chest's estimate path and the noise variance's format, so their
  figures in this file are from the earlier tree. `make latency` and `make sweep` were run on
  the tree with the new acquisition and narrow-mode rules, before the chest, noise-variance,
  front-end clipping and demapper changes were merged.

Model:
- The model's four-stream 64-QAM round trips at 30 dB in 50 ns Rayleigh fading fail in 2
  of the 212 round-trip cases (basic mode, MCS 6 and 7, short guard), kept as strict expected
  failures in `model/tests/test_roundtrip.py`. At 50 dB all decode.
- For the earlier sum of a timeout record's coarse estimate the model takes the gain before
  a detection as the search gain, or, after an acquisition timeout, as the gain of the
  detection that timed out. It does not model the return towards the search gain 160 sets after
  a timeout, nor the restart that comes with it.
- The model's post-detection SINR is about 2 to 4 dB optimistic at every SNR against the
  true channel, from channel-estimation error. The design computes it the same way, so the
  record comparison is not affected.

Surviving mutants (deliberate test bugs in `dv/mutants/mutants.tsv`):
- `M063`: waived in the table. The mutant widens the prep QR lanes' step select past the
  2-bit step, which slang rejects. Verilator reads the missing bits as 0 and picks the same
  entry. The equivalence proof holds with the large build's parameters, and with the small
  build's it fails in the reset cycle from an arbitrary state, so it is not proved.
- M041 and M042 were added by hand during the chest rework rather than drawn by the script.
  M051 to M060 were drawn over the folded prep, the chest, the tracker and the detector.
  M061 to M064 were drawn over the rewritten prep QR datapath alone, and M065 to M072 over
  the units that had no row (the common blocks, `dvr_coef_store`, `dvr_fft_win` and
  `dvr_outbuf`).

Other weaknesses:
- The `fdbuf` bench counts a different number of checked bins from run to run at the same
  seed, so its random stimulus depends on something besides the seed. Every run passes, but a
  failure could not be replayed exactly.
- The receiver's copy of the gain index resets to 0 where the AGC's resets to 64, so the top
  level sees a gain change at the enable and the DC estimates hold for the first 16 sets.
- The deinterleaver's `ready` now depends through the flush tag compare on the flush port,
  and through the demapper's enables that reaches the detector's FIFO pop in the same cycle.
- Verilator is two-state, so the checkers' unknown-value assertions cannot fire; a missing
  reset is found only through the random initial state.
- Verilator's line coverage gives 0 to the arms of a `case` that return a constant from a
  function, even where every arm runs, so lookup functions show missed lines. Its branch
  coverage never counts the taken arm of an `if` that returns from a function called from
  combinational logic, and it drops the branch points of an `if`-`else` chain that assigns
  constants. The detector's functions with several exits therefore set one result and
  override it in single-armed `if`s, which both count.
- The detector's limit on the chain sum (`shift_soft` in `dvr_mimo_det`) is never reached by
  a test in either build. It needs a data bin about 512 times the level that the channel
  estimate gives its subcarrier, for example a strong interferer that starts after the
  training on a faded subcarrier.
- The closure proof of packet control assumes an acquisition timeout within 1,152 cycles
  of the detection and takes the smallest watchdog limits (margin 0, normal mode, up to 3
  data symbols). The detector's re-arm proof cuts out the correlator, so its refill after
  `air_done` and the power-rise compare are not proved. The packet table is proved at its
  design size of 4 entries and the output buffer with a 32-word ring. The counter saturation
  proof has no planted fault, because saturation lies beyond any bounded run from reset.
- After a slip insert the front end emits the repeated sample set one cycle after the
  original. The window unit takes it, and the sync unit counts it but keeps it out of its
  correlators, which need three cycles per set.
- The coarse update reaches the NCO within about 3 sets of the T1 start, so the first sets of
  the T1 window can still run at the last early estimate rather than the coarse one. The fine
  sum leaves those products out, but the legacy estimate keeps them. Bringing the update
  earlier needs the coarse angle before the falling edge is known.
- In a trial of `top_e2e.preempt_loss` with the stronger packet's signal lost while the
  preempted one was still on air under it, the preempted packet's end, which nothing
  follows, gave a false detection on the correlator's transient after it (cause 1, large
  build). The case now lets the preempted packet end under the stronger one.
- In narrow mode the AGC steps on clipping of the 20 MS/s codes but raises the gain by the
  law on the decimated power, so a signal with most of its power outside the narrow band
  could be raised back into clipping. No case has such a signal.
- `make sweep` runs `mcs_full` (192 one-stream cases per build, every narrow-mode packet on
  both half-band phases) outside CI. It passes in both builds, every payload bit-exact and
  every record within its tolerance.
- With two-stream short packets the design's SCO can lie more than 2 ppm from the model's
  (3 of 28 random draws before the fine-boundary rule was shared, none in the suite).
- Some multipliers still work on fewer than half of the cycles at the top rate, each for a
  reason given in its unit note: the front end's half-band (idle in normal mode), the once
  per sample set products of the AGC and acquisition (1/3), the tracker's (its 64-cycle
  latency, not its rate, limits the sharing) and two detector groups (one angle per cycle
  with one stream, three products per cycle in the decision loop).
- The detector's 48-entry output FIFO (about 18,000 cells) and the acquisition's fine-sum
  history (64 x 64 bits, about 23,000 cells) are held in flops.
- A priority read of the chest lets the tracker and the detector wait up to three cycles for
  an FD-buffer grant instead of two. The `track` and `mimo` benches run the FD buffer with a
  chest model that never asks for priority, so their latency figures with arbitration do not
  include it. In the `chest` bench only two-stream passes ask, 12 to 36 times per 16 packets.
