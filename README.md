# Dover-RX

Dover-RX is a MIMO-OFDM baseband receiver for a long-range drone video and telemetry link.
It takes 12-bit I/Q samples at 20 MS/s from up to four receive chains, decodes one to four
spatial streams and returns each packet's payload and a status record over AXI4-Stream. It is
configured over APB4 and raises an interrupt for the host. Everything runs on one 60 MHz clock
in IHP SG13G2. The large build has four chains and four streams and the small build two of
each, both from one RTL through the `NUM_CHAINS` and `NUM_STREAMS` parameters of `dvr_rx`.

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

## Features

- Streams: one to four spatial streams, up to 216 Mbit/s in the large build (240 Mbit/s with the short guard) and 108 Mbit/s in the small build.
- Chains: up to four receive chains of 12-bit I/Q at 20 MS/s, with DC removal, saturation counting, an AGC that returns a 7-bit gain index to the transceiver, and detection summed over the chains.
- Code rates and modulation: MCS 0 to 7, BPSK to 64-QAM on 48 data and 4 pilot subcarriers of a 64-point FFT, the K=7 convolutional code (133 and 171 octal) at rates 1/2, 2/3 and 3/4, and one 64-state soft-decision Viterbi decoder per stream.
- Modes: basic mode (sorted MMSE QR) and beamformed mode (D^-2 M^H filter), both with ordered successive cancellation and LLRs scaled by the post-detection SINR.
- Guards: the 0.8 us guard and the 0.4 us short guard on data symbols.
- Narrow mode: 10 MHz at half the sample rate, through a half-band decimator in the front end.
- Offsets tracked: coarse and fine CFO from the training, then residual CFO and SCO from the pilots through a second-order loop into the NCO, a frequency-domain phase ramp and sample slips.
- Packet control: header CRC and support checks, payload CRC-32, preemption by a stronger preamble, signal loss and timeouts, with one status record for every detected packet, in arrival order.
- Host side: APB4 registers taken at each packet start, an 8 KiB output buffer that truncates and flags a packet when the host stalls, payload and status record on AXI4-Stream, an interrupt, and the register header `sw/dvr_regs.h`.

## Measured results

The benches named below run in `make test` on every CI run, and the other targets are run by hand. Where a target ran on an earlier tree than this one, the row says so. The last RTL changes of this tree are the pivot scaler's shorter path in the prep, the detector's cancellation terms scaled from a register of the coefficient row and the correlator's floor after a mode change on a path of its own, each with the same values at the unit's ports, cycle for cycle. `make synth` ran on this tree and `make pnr` ran on it unit by unit for the units named under Known issues. `make latency`, `make sweep`, `make detect` and `make impl_loss` ran on a tree before the DC mends and these changes and were not run again, `make gate` ran on an earlier tree, and `make offsets` has no figure.

| figure | requirement | measured | bench or target |
|---|---|---|---|
| last sample to last payload byte, 1 to 4 streams, both guards, normal and narrow mode, short and 4,095-byte packets | at most 20 us (1,200 cycles) | 598 to 868 cycles (10.0 to 14.5 us) in 72 cases. Every payload and record field passes but one payload CRC flag of one large-build case, where the model's record on a tied boundary fails its CRC and the design's payload passes (Known issues) | `make latency` |
| payloads at 30 dB, one stream, every MCS, both guards, normal and narrow mode | bit-exact | bit-exact in every case run | `top_e2e.smoke`, `mcs`, `short_guard` |
| payloads at 40 dB, two to four streams, every MCS | bit-exact | bit-exact, every record field within its tolerance in both builds | `top_e2e.mcs_streams` |
| longest packet: four streams, MCS 7, short guard, 4,095 bytes at 30 dB | bit-exact within 20 us | bit-exact, 856 cycles (14.3 us) | `top_e2e.max_packet` |
| long sweep, 192 one-stream cases per build, narrow mode on both half-band phases | payloads bit-exact, records within tolerance | passes in both builds, 192 records each with no mismatch | `make sweep` |
| false triggers on 10 ms of noise | at most 5, each closed by a record | 0 in both builds | `top_targets.false_alarm` |
| packets detected at 3 dB SNR on every chain, 50 ns multipath drawn per packet | at least 99% | 100 of 100 in each build (`top_targets.detect`). With 1,000 packets per build (`make detect`) 1,000 of 1,000 in each build (one-sided 95% bound 99.7%), no record outside a packet. As information, on Rayleigh draws with a 3 dB mean 951 (large) and 907 (small) of 1,000, where the model detects 952 and 907 | `top_targets.detect`, `make detect` |
| loss at each combination of +-200 kHz CFO and +-40 ppm SCO, 4,095-byte BPSK rate 1/2 packets, 50 ns multipath, both builds | at most 0.5 dB | no figure yet. On this tree 1,816 small-build and 1,012 large-build packets have run (see Known issues). An earlier run of 1,008 small-build packets on an earlier tree put 10% PER at 6.13 dB for +200 kHz with +40 ppm and 6.10 dB for +200 kHz with -40 ppm, with no full zero-offset point, and an earlier reduced AWGN run put the four combinations -0.13 to 0.09 dB from zero offsets (2.15 dB) | `make offsets`, counts in `dv/tb/top_targets/offsets_results.tsv` |
| implementation loss at 10% PER, MCS 7, all streams, 0.8 us guard, 400 packets per point | at most 1.0 dB from the model, with the 0.8 us guard (the requirement names no guard) | large build -0.05 dB (34.23 dB against the model's 34.28 dB), small build 0.33 dB (32.97 dB against 32.64 dB), 4,800 packets in all. A few packets more or less per point move a crossing by tenths of a dB. The small build lost 1.02 dB with the earlier 64-step Viterbi window | `make impl_loss` |
| truncated packet after the host stalls past 8 KiB | flagged, next packet complete | flagged, next packet complete, counters agree | `top_e2e.stall_8k` |
| record SINR against the model, clipped at the row format's 36.1 dB | within 0.5 dB (2 codes) | within 2 codes in every passing case | `top_e2e` |
| record SINR and SCO, 12 short packets per stream count at 30 to 40 dB, SCO spread over +-40 ppm | SINR within 2 codes, SCO within the test plan's tolerance | every field matches in both builds, including the 2-stream MCS 7 packet at 39 dB that the 64-step Viterbi window lost | `top_e2e.sco_part`, `sco_draw` |
| FFT error (rms per burst) and latency (last sample in to last bin out) | at most 2 LSB, inside the 220-cycle window and FFT budget | 0.28 to 0.46 LSB (worst burst 0.57 LSB), 84 cycles | `fft` |
| window and FFT latency, stream-training and data windows | at most 220 cycles | 215 cycles | `fft_win` |
| front-end latency | at most 30 cycles | 11 cycles (20 in narrow mode) | `fe` |
| chest latency, last training slot to the 4th pilot | at most 32 cycles, 96 with smoothing | 22, or 93 with the five-tap kernel | `chest` |
| tracker latency, symbol in FD buffer to phase and ramp out | at most 64 cycles | 60 cycles, at most 63 with FD-buffer arbitration | `track` |
| detector latency, complete slot with its phase to first soft symbol | at most 24 cycles | 20 cycles (21 to 24 with stalls and flushes) | `mimo` |
| detector SINR against the model, well-conditioned channels | within 0.5 dB | 0.008 dB (4x4), 0.017 dB (2x2) | `mimo` |
| prep's SINR loss against the floating-point prep, 50 ns multipath at 25 to 35 dB, both builds and modes | within the prep's 0.1 dB share of the 1.0 dB loss budget | at most 0.001 dB mean and 0.005 dB 99th percentile, the integer model bit-exact on all 28 `mimo` cases of an earlier tree, whose pivot scaler gives the same bits as this tree's (both pass the `mimo_scale` bench, which checks every bit against the exact rounded product) | `make quant` |
| channel matrices into prep, and detector output with four streams | one subcarrier per 2 x N_ss cycles, 192 cycles per symbol | exactly 2, 4, 6 and 8 cycles for 1 to 4 streams, 192 cycles | `chest`, `mimo` |
| fine boundary against the true T1 start, 50 ns multipath at 10 and 30 dB | within the unit's documented window | inside it in every case | `sync` |
| Viterbi final traceback, and input stalls over 10,000 steps at one step per cycle | at most 150 cycles, no stall | 101 cycles with the 96-step window (69 with 64 steps), no stall at rates 1/2, 2/3 and 3/4 | `viterbi` |
| line and branch coverage per unit and over the design in both builds, and the test plan's cover points over the `top_e2e` scenarios | at least 90% each, every cover point hit | design 98.3% of lines and 97.9% of branches (large), 98.2% and 97.6% (small). Every unit at or above 90% but `dvr_rx` lines (89.3%), and every cover point hit but those under Known issues | `make coverage` |
| formal proofs on small instances | every listed property proved | 10 proofs by k-induction and 9 cover tasks pass on this tree (depths in the Test plan page). 9 of 9 planted faults were caught on an earlier tree | `make formal`, `make formal_faults` |
| mutants killed or proved equivalent | every row, at most two waived | 52 of 63 killed and 11 proved equivalent (`M005`, `M034` and `M037` with both builds' parameters), none waived, on this tree. `M032` left the table when its line was removed, and `M063` because slang rejects it | `make mutants`, `make equiv` |
| size of the large build, counted on the timed netlist with the buffering and hold repair that layout needs | at most 2.0 million cells and 25 mm² with macros | met: 1,354,280 cells and 24.09 mm² with 85 macros (1,256,210 cells and 22.68 mm² as synthesized). The small build is 737,082 cells and 13.58 mm² | `make synth` |
| layout unit by unit at 60 MHz, slow and fast corners | every net routed, no router DRC violation, no negative setup or hold slack | clean: `dvr_fe`, `dvr_sync` (at the small build's size), `dvr_deint` and `dvr_coef_store` on this tree, and `dvr_fft_win`, `dvr_fdbuf`, `dvr_demap`, `dvr_pkt_ctrl`, `dvr_track`, `dvr_outbuf`, `dvr_viterbi`, `dvr_fft`, `dvr_regs`, `dvr_payload` and `dvr_hdr` at their large-build sizes on earlier trees whose later changes did not touch them. Missed: `dvr_mimo_prep` at the small build's size misses setup after global routing (-0.13 ns). Not finished: `dvr_chest` at the large build's size, `dvr_agc_det`, and `dvr_mimo_det` at the small build's size (Known issues, and the Implementation page under Place and route) | `make pnr` |
| setup and hold slack at 60 MHz, whole builds with the reset timed, slow and fast corners | no negative slack | setup 6.15 / 9.28 ns (large) and 5.81 / 9.33 ns (small), hold 0.004 / 0.010 ns and 0.002 / 0.017 ns after hold repair (slow / fast) | `make synth` |

## Build and test

CI runs `bash .ci/run`, which installs the Python packages the checks use and calls `make -j3 --output-sync=target lint test elab coverage formal mutants equiv`. The proofs run beside `make test`, and coverage and mutants wait for it. The targets below it run by hand.

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on both builds and on every unit, logs under `build/lint` |
| `make test` | every testbench under `dv/tb`, one case per core (`TEST_JOBS`), on fixed seeds with assertions and coverage on, the `top_e2e` and `top_targets` cases in both builds, and the model's pytest suite |
| `make elab` | Yosys (`read_slang`) on both builds and every unit, failing on a latch, a combinational loop, an undriven or a multiply driven net |
| `make coverage` | line, branch and cover-point figures merged from the data of `make test`, against 90%, with exclusions and reasons in `dv/coverage/exclusions.txt` |
| `make formal`, `make formal_faults` | SymbiYosys proofs by k-induction and cover tasks on small instances (`dv/formal`), and outside CI each proof against its planted fault from `dv/formal/faults.tsv`, which must fail |
| `make mutants`, `make equiv` | every row of `dv/mutants/mutants.tsv` applied to a copy and run against its bench case, and the equivalence proofs of the survivors in `EQUIV_IDS` |
| `make latency`, `make sweep` | latency in every mode against 20 us, and the long top-level sweep over MCS, guards, modes and lengths |
| `make detect`, `make offsets`, `make impl_loss` | the detection, offset-tolerance and implementation-loss targets (`DETECT_PACKETS`, `OFFSET_PACKETS`, `IMPL_PACKETS`), printed against the requirement |
| `make noise_rates` | cause-1 records on the noise after packets of every kind and on noise alone, with `DET.PLATEAU` 8 and chain 0 searching, in both builds and in the model, with their rates, intervals and a Poisson test |
| `make quant` | the prep's integer model against every `mimo` row, and the SINR loss of each word width |
| `make synth`, `make gate`, `make pnr` | synthesis and timing, gate-level runs and unit-by-unit layout, described on the Implementation page (needs `FLOW_HOME` and `PDK_ROOT`) |
| `make regs` | regenerates `sw/dvr_regs.h` and the register tables from `sw/gen_regs.py` |

One test or a group runs with `python3 dv/run_tests.py NAME...`, where a name is matched as a prefix, with logs in `build/tests/<case>/log.txt`.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, SymbiYosys with Bitwuzla, Verible, Icarus Verilog 13 for `make gate`, the OpenROAD flow with the `ihp-sg13g2` platform, and Python 3.11 with NumPy, SciPy and pytest.

## Release 1.0

Every feature listed above is built and runs at the top level, and both builds meet their size and timing budgets in `make synth`. The tree becomes release 1.0 when `make pnr` has taken every unit to a clean layout, the gate-level packet has passed on this tree and every target has its figure. It still lacks the following, each listed under Known issues:
- a clean layout of `dvr_mimo_prep`, and finished layouts of `dvr_chest` at the large build's size, `dvr_agc_det` and `dvr_mimo_det` (`make pnr`),
- `make latency`, `make sweep`, `make detect` and `make impl_loss` on this tree,
- the gate-level runs (`make gate`) on this tree's netlists,
- the offset-tolerance figure (`make offsets`).

## Repository layout

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file, with `dvr_large.f` and `dvr_small.f` |
| `dv/` | testbenches (`dv/tb`), bound checkers (`dv/chk`), testbench library (`dv/lib`), mutants (`dv/mutants`), proofs (`dv/formal`), coverage report and exclusions (`dv/coverage`), gate-level runs (`dv/gate`) |
| `model/` | the floating-point reference model (`dvr_model`) and its tests |
| `doc/` | the specification in reStructuredText, with ports and registers in `doc/interface.rst` and implementation results in `doc/implementation.rst` |
| `sw/` | the register header for software and its generator |
| `syn/` | the synthesis and timing scripts of `make synth`, and in `syn/pnr/` the layout configuration, macro placement, power grid and report script of `make pnr` |

## Known issues

Each line names a failing test, a coverage shortfall, a surviving mutant, a missed target, unfinished work or a weakness, and why. The tests, coverage items and mutants named at the start of a line still run in `make test`, `make coverage` and `make mutants`, and their failure is reported but does not fail the run.

### Failing tests
- `top_e2e.saturation_narrow_small`: in case 2, a 17-symbol MCS 4 packet 50 dB over the AGC target, the record SCO is -41 where the model gives 6 (tolerance 33). The design steps the gain down three times on clipping and detects the packet about 194 samples after its start (`DET_TIME`), while the model, which has no search AGC, detects it 126 samples in. The late detection does not explain the SCO, because the model started later, so that it detects the packet 134 to 234 samples in, still gives 4 to 7. It has not been traced.
- `top_e2e.late_chain_mask_large`: a fault of the case's expectation. The write that drops chain 0 117 to 123 samples into the packet closes it with cause 7 as the model closes it, and the design then gives no record of the packet, as in `top_e2e.tail_meet_large`. The expected record after the close is the model's on chain 1 over the whole capture, which decodes the packet. In all seven cases the next packet's record, which agrees with the model's on both chains, is compared against it, and the last expected record never arrives. With no boundary of the cut packet after the write, the window checker's boundary-age bound, which the case was written for, is not exercised.
- `top_e2e.late_chain_mask_small`: as `top_e2e.late_chain_mask_large`, in all seven of its cases.
- `top_e2e.tail_meet_large`: a fault of the case's expectation. The mask write 120 to 122 samples into the packet closes it with cause 7 as the model closes it. The relearn that the packet's rewind owes comes at the write and learns from the packet itself (Microarchitecture, Top-level connections), so the design does not detect the packet again and gives no record of it. The expected record is the model's, run from the write on with the last chain and without the 16 sets that the detector ignores after a restart, which takes the packet up from what is left of its short training and decodes it. The next packet's record, which agrees with the model's, is compared against that one, and the last expected record never arrives. The case was written for `no_decision_in_restart` at the end of the packet's tail, which holds in all three draws.
- `top_e2e.tail_meet_small`: as `top_e2e.tail_meet_large`, with the write 119 to 122 samples into the packet, in all four of its draws.
- `top_e2e.dc_unfollowed_large`: in case 3 (an MCS 9 header, enabled 11 samples before the packet) a plateau of 8 sets qualifies on the packet's own body 709 samples after its start, after the close and the return to the search gain, on the partial sums of the correlator's refill, and gives a cause-1 record at the packet's RSSI (-23 to -27 dBFS, GAIN 67) where the model, which has no search AGC, finds none. It is the refill weakness listed below for `DET.PLATEAU` 16, more frequent with a plateau of 8. The five other cases, and the other runs of the DC scenarios, give each packet's own record and nothing after it.
- `top_e2e.dc_after_mask_large`: a fault of the case's expectation in case 5 (a short training alone), because the model has no DC residual. The burst with chain 1 off leaves a residual in the snapshot that the detection rewinds to, which keeps the correlation up after the training, so the falling edge comes late and the coarse sum holds the residual. The timeout record's CFO is -2,016 (about -2.4 kHz) where the model gives 633 (0.75 kHz), 2,649 codes apart against a tolerance of 2,181 (2.6 kHz). Nothing follows the packet, and the other eleven cases pass.
- `top_e2e.dc_relearn_large`: with `DET.PLATEAU` 8 and chain 0 searching alone, a cause-1 record at the noise's level (RSSI -66 dBFS, GAIN 110) comes 722 samples after the body of an MCS 9 header in case 38, and in case 4 (a decoded packet) 3,213 samples after the packet, in the noise between cases, where the next case's `CTRL` write closes it with cause 7 as case 5's first record. Both are false triggers on noise in the state that noise alone gives. A trace of both builds' records showed chain 0's offset at (0, 0) with no hold over the 70 sets before each plateau, the raw stream equal to the converter's codes, full sums at the search gain, no tail and no blind time, and threshold decisions recomputed from the dumped stream that agree with the design's on every full set. The rate of such records does not differ from that on noise alone: `make noise_rates` gave 0.173 per ms (95% interval 0.137 to 0.216) on 450 ms after packets of every kind against 0.134 per ms (0.096 to 0.182) on 299 ms of noise alone in the large build, 0.173 and 0.130 per ms (0.093 to 0.178) in the small one (Poisson test p = 0.19 and 0.16), with the model at 0.162 and 0.120 per ms on the same captures, all under the requirement's 5 per 10 ms. The model finds nothing on these draws because it runs on the unquantized wave, whose correlation dips under the threshold inside each of these plateaus. A case that expects no record over many milliseconds of noise with `DET.PLATEAU` 8 therefore fails on some draws. The other 58 draws give each packet's own record and nothing after it.
- `top_e2e.dc_relearn_small`: as `top_e2e.dc_relearn_large`, with chain 0 alone in cases 7, 15, 42 and 50 (a decoded packet, a header CRC failure, an MCS 9 header and a short training alone). Cases 7, 15 and 42 give one cause-1 record each at -63 to -64 dBFS on the noise after the packet, 603 to 1,440 sets after the relearn with the estimate settled within 0.2 LSB of zero, which are false triggers on noise as in the large build. Case 15 gives a first one at -41 dBFS inside the body, the `DET.PLATEAU` 8 weakness on a body that nobody follows listed below, which the rewound estimate of the fast start, held under the packet's tail as the rules ask, tips over the threshold (its weakest set reads 0.503 where the converter's codes without the offset give 0.489). In case 50 the short training's own record closes with cause 5 and a CFO of 93,992 where the model gives a timeout and 51: the sync unit's check for the second long-training symbol passes on the noise after the training (best energy 330,900 against a bound of 304,200), with the same result under a forced perfect DC estimate, and the CFO is the fine estimate taken on that noise. The model, started one sample earlier on the same wave, passes that check too and closes with cause 5. Case 24 (an MCS 8 header, both chains) gives a cause-1 record at the body's level after the close, the `DET.PLATEAU` 8 weakness on a body that nobody follows listed below.
- `top_e2e.latency_full_large` (`make latency`, outside CI): in one of 48 cases (four streams, MCS 7, long guard, narrow mode, 4,095 bytes at 40 dB) the design's fine boundary lies a sample from the model's, on a tie, and the model's record for that candidate boundary fails its payload CRC where the design's payload passes. The latency of that case (855 cycles) and every other field match.
- `top_e2e.sco_study_large`: (outside CI) a 4-stream MCS 7 packet at 31 dB, below the large build's 10% PER point of 34.2 dB, fails its CRC-32 in both the model and the design, with different wrong bytes.

### Coverage shortfalls and mutants
- `coverage.dvr_rx`: lines 89.3% in both builds, because Verilator counts the three return arms of `ltf_count` in `dvr_pkg` as 0 although every stream count runs.
- `cover.records.cause.packet_timeout`: no top-level scenario holds a unit off past the watchdog, and the model does not predict the cause. The `pkt_ctrl` bench covers it.
- `cover.records.cause.internal`: no top-level scenario runs out of FD-buffer slots, because disabled chains and flushed tags take none. The `fdbuf` and `pkt_ctrl` benches cover it.
- `cover.staging.in_flight.packets[2]`: at most two packets are in flight at the top level, because a record enters the buffer within 1,200 cycles of its packet's end. The `pkt_ctrl` and `outbuf` benches cover three and four.
- `cover.staging.in_flight.packets[3]`: as `cover.staging.in_flight.packets[2]`.
- `cover.staging.waiting.records[1]`: at most one record waits in staging at the top level, for the reason given for `cover.staging.in_flight.packets[2]`.
- `cover.staging.waiting.records[2]`: as `cover.staging.waiting.records[1]`.
- `cover.staging.waiting.records[3]`: as `cover.staging.waiting.records[1]`.
- Rows M041 and M042 were added by hand during the chest rework, not drawn by the script.

### Missed targets and unfinished work
- Offset tolerance has no loss figure. The results of earlier trees (`dv/tb/top_targets/offsets_results.tsv`) do not count for this one. `make offsets` ran on it on two and then three cores beside layouts, synthesis, CI and the other targets and was stopped after 1,816 small-build and 1,012 large-build packets; the counts are in the results file, and no loss was computed. It needs about 1,650 packets per build (about 10 core-hours in the small build and 18 in the large one), and resumes from the file.
- Layout (`make pnr`): `dvr_mimo_prep` (at the small build's size) misses setup after global routing by 0.13 ns at one endpoint, on a path from the lanes' `x2_r` into `row_word`, and `make pnr` fails on it. Its macros in four rows and the pivot scaler's shorter path each gained part of the 0.44 ns that it missed by before (-0.27 ns with the four rows alone). Three layouts were stopped before they finished. `dvr_chest` at the large build's size had 0.04 ns of setup slack after global routing, and its detailed routing ended the first pass with 106,781 violations, nearly all Metal2 spacing and shorts, while global routing had left Metal4 and Metal5 under 5% used. `dvr_agc_det` routed with no violation after eight passes, with 0.02 ns of setup slack after global routing, and was ended in the antenna repair, so it has no final timing. `dvr_mimo_det` had 4.29 ns of setup slack after global routing, and its detailed routing went from 36,447 violations after the first pass to 18,989 after the second, again nearly all on Metal2, and was stopped in its third. The same Metal2-bound routing in both units points at the layer settings of global routing, which were not changed. The layouts of `dvr_fe`, `dvr_sync`, `dvr_deint` and `dvr_coef_store` are of this tree's RTL. Figures and the other units are on the Implementation page under Place and route.
- The prep's word widths have been studied (`make quant`, Microarchitecture page under Prep word widths) but not changed. One fraction bit of the entries and norms and one exponent bit can go, which saves about 3,700 of the prep's 393,000 cells. The mantissa can shrink only with a looser near-singular rule in the `mimo` bench.

### Model and other weaknesses
- `column` in `dvr_payload` and `overflow_count` in `dvr_fft_scale` have no reset. Each is written before its first use (at a packet's start and at the first bin of every burst), so nothing relies on its start value, but both steer control, and the gate-level cell models keep them unknown after that write (Implementation page under Gate level). They are left without reset in this tree, because both units are laid out.
- The gate-level packet (`make gate GATE_STEPS=e2e`) starts every flop of the netlist from a fixed pseudo-random state, because the PDK's cell models keep a register without reset unknown even after the RTL has written it (Implementation page under Gate level). At gate level it therefore cannot show a register without reset whose start value reaches a control decision. Only the four-state run on the RTL (`GATE_STEPS=e2e_four_state`) looks for that.
- `top_e2e.dc_relearn_plateau` passes on the RTL before the DC mend of the rewind after a relearn too, so it does not show that fault. With the reset `DET.PLATEAU` no plateau qualified on the noise after the packet in its 51 draws per build, nor in a probe of 180 draws per build that the suite does not hold (every kind, lead 3 to 11, chain 0 alone and every chain) or of 36 draws per build with a second packet 100 or 200 samples after the first. `top_e2e.dc_relearn` shows it with `DET.PLATEAU` 8.
- With the reset `DET.PLATEAU` a short training alone on chain 0, enabled 3 to 11 samples before it, is detected only after the 64-set fast start and the refill, about 135 samples in, so its timeout record's coarse CFO takes noise after the training and lies 3 to 10 kHz from the model's, which has no fast start (5 of the 36 such draws of a probe in both builds). `top_e2e.dc_relearn_plateau` leaves those draws out.
- `top_e2e.flush_track` and `top_e2e.slip_loss` pass on the RTL before the flush and slip mends too, so they do not show the faults they were written for. `top_e2e.flush_track_pop` and `top_e2e.slip_flush` do, on fixed draws that were seen to hit the cycle.
- The design drops the tracker's reports during any run of low power, also one that ends without closing the packet, where the Interface rule leaves out only the run that closes it. A record that closes soon after such a run can then carry an older symbol's SCO. No case has such a run.
- The floor of the search is learned from the body of a packet found on air while no floor is known (after a reset, or after less than 256 sets of search), and stays at the body's power until the first set 3 dB below it. The front end's level watch then clears the estimates. If the noise rises more than 3 dB while the search is stopped, a tail of an unknown packet lasts until the next detection.
- The front end's level watch clears a chain 16 to 32 sets after a body ends, ahead of a plateau on the learned residual for the reset `DET` fields. A much shorter `DET.PLATEAU` could let the residual qualify first. No case runs it.
- A detection during the first 64 unheld sets of a DC relearn (16 or more sets in, after the detector's restart) leaves the estimate at its mean of those sets for that packet, because a rewind skips stale snapshots. If the packet then closes early, its tail, which owes a rewind, holds that mean, and the tail's search could qualify a plateau on its residual. Found by reading the design; no case has been seen to do it.
- The end of a body in a tail keeps the search blind for 48 sets, and so does every 3 dB dip of the body under its highest set. A packet whose short training starts in the last sets of a body that nobody follows, or in such a dip, is taken up to 48 sets later than its plateau would allow, so one that starts late in a dip of a long body can be missed. `agc_det.tail_meet` takes all 144 of its late packets. Dips are the more frequent over a tail of an unknown packet, whose level is its highest set.
- With `DET.PLATEAU` 8 a plateau can qualify on the body of a packet that nobody follows, inside its tail, and give a record at the body's level. A probe of the DC scenarios on 85 draws per build that the suite does not hold (header CRC failures, MCS 9 headers and short trainings alone, 30 to 45 dB over the noise, enabled 3 to 200 samples before the packet, both `DET.PLATEAU` values, on the top-level bench) saw it in 2 small-build and 3 large-build draws, all with `DET.PLATEAU` 8, 710 to 2,846 samples after the packet's start. Three came about 710 samples after the start, where `top_e2e.dc_unfollowed_large` case 3 has its record, which was traced to the refill after the close's return to the search gain; those three were not traced. One traced small-build draw (header CRC failure, 40 dB, enabled 13 samples before the packet, packet seed 20002 of the bench generator's unfollowed packet) had no refill: at the search gain the delay-16 correlation of the OFDM body stayed over the threshold on full sums for 8 sets, 433 samples before the body's end, and gave a cause-1 record at GAIN 73. The RTL before the DC relearn gives the same records, and the reset `DET.PLATEAU` gave none in those draws. A tail with a locked level takes a plateau as the search does; taking one there only above the body's level, as a preemption on air must be, has not been tried.
- In one draw of that probe (small build, reset `DET` fields, a short training alone 30 dB over the noise and enabled 6 samples before it, packet seed 20306 and noise seed 21306 of the bench generator's unfollowed packet) the timeout record's CFO is -43,568 (about -52 kHz) where the model gives 183, with RSSI and GAIN within tolerance. The RTL before the DC relearn gives the same record. It has not been traced.
- With `DET.PLATEAU` 8 a plateau can qualify on noise in the refill after a packet's close, from the DC relearn at the end of its hold. `make noise_rates` saw it once in 180 draws (large build, a decoded 80-byte MCS 2 packet at -24 dBFS, chain 0 alone, enabled 10 sets before it, packet seed 30036): a cause-1 record 53 samples after the packet's end, where the model gives none. In wide mode the detector's refill after the relearn starts on the same set as the estimate's fast start, whose second and third sets carry the residual of a mean of one or two sets ((-2, -1) and (-1, 0) LSB on noise of about 1 LSB rms). As the older sets of the refill's first products, whose power the sum E leaves out, they held |C|/E at 0.53 on the 19-product sums for 8 sets, and forcing the estimate to zero there removes the record. A model of the refill on noise puts an 8-set plateau at 3.6% of refills as designed and 2.1% with an exact estimate, so most of it comes from the partial sums of any refill. Leaving the first 8 sets of every fast start at 0 stopped it but delayed detection after a re-enable (`top_e2e.dc_reenable`), and taking plateaus only on full sums after a restart would move the first decision after a close from about 40 to 64 sets, so neither is in this tree. The rates after packets and on noise alone do not differ beyond chance (under `top_e2e.dc_relearn_large`).
- A detection on the partial sums of a refill locks its tail's level from those sums, about 2.8 dB under the noise's power on full sums, so with no floor known (after a cleared start) the tail does not end and holds the DC estimate of chain 0 until the next detection. It was seen after the record above (about 35,600 sets).
- With `DET.PLATEAU` 16 the detection bench once saw a plateau qualify on the partial windows of an OFDM body after a timeout's return to the search gain (one of 60 packets), and coarse boundaries of packets taken late in a refill come out early in the partial window (12 sets early was seen). Both come from the refill after a gain change and are older than the blind time.
- Rows of a closed packet whose tag comes back are kept from the detector by timing alone: the new pass's first row reaches the coefficient store 4 (small build) and 12 (large) cycles before the first header vector at the least. `a_rows_current` checks it in every top-level case.
- With the short guard, payloads of three or four streams at MCS 6 and 7 in 50 ns multipath have an error floor. With four streams, packets over 50 ns Rayleigh channels still fail at 46 dB (2 of 16 in one run), so the implementation-loss figure holds for the 0.8 us guard only.
- Four-stream 64-QAM round trips at 30 dB in 50 ns Rayleigh fading fail in 2 of 212 cases (basic mode, MCS 6 and 7, short guard), kept as strict expected failures in `model/tests/test_roundtrip.py`. All decode at 50 dB.
- For a timeout record's coarse estimate the model does not follow the return towards the search gain 160 sets after a timeout, nor the restart that comes with it.
- The model has no packet tail. With `DET.PLATEAU` at 8 it qualifies the transient at the end of a body that nobody follows, which the receiver's blind time hides, so `top_e2e.dc_unfollowed` takes the model's records up to the body's end and wants none from the model started 48 sets later.
- With `DET.PLATEAU` at 8 a plateau qualifies soon after the search restarts at the end of a fast start, on sums that hold only 15 to 20 sets, so the RSSI and gain of that detection lie 3 to 4 dB from the model's, which measures the whole short training. `top_e2e.dc_unfollowed` allows 5 dB for both.
- The post-detection SINR is 2 to 4 dB optimistic against the true channel, from channel-estimation error, in the model and the design alike, so the record comparison is not affected.
- Where the model's fine boundary sits on a tie of the matched filter (80 of the 574 `top_e2e` records that an earlier tree's cases gave, before the later scenarios were added), the record is held to the candidate boundary whose record has the nearest SCO, so a one-sample boundary error of the design goes unseen on those packets.
- The decoder's idle cycles after a block's first symbol are counted by the deinterleaver's checker and printed at the top level, where no test asserts them. The `deint` bench asserts that none occur.
- Verilator is two-state, so the checkers' unknown-value assertions cannot fire and a missing reset is found only through the random initial state. Its coverage also misses some function arms that run, so lookup functions show missed lines and the detector's functions use single-armed `if`s.
- The detector's chain-sum limit (`shift_soft` in `dvr_mimo_det`) is never reached by a test, because it needs a data bin about 512 times the channel estimate's level.
- The proofs are limited in scope. Closure assumes an acquisition timeout within 1,152 cycles and the smallest watchdog limits (margin 0, normal mode, up to 3 data symbols), the detector's re-arm proof leaves out the correlator, the packet table is proved at 4 entries and the output buffer with a 32-word ring, and counter saturation has no planted fault.
- After a slip insert the front end repeats a sample set one cycle after the original, which the sync unit counts but keeps out of its correlators.
- The first sets of the T1 window can run at the last early CFO estimate, because the coarse update reaches the NCO about 3 sets after the T1 start, and the legacy estimate keeps those products.
- A preempted packet that ends after the stronger packet's signal is lost gave a false detection (cause 1, large build) in a trial, and `top_e2e.preempt_loss` now ends it under the stronger one.
- The gate-level packet is played at 30 dB and -26 dBFS, where the gain that the transceiver applies barely matters, so it checks the AGC's index more than the gain's effect.
- The `top_e2e.disable` scenario runs in normal mode only, and the specification gives no time from setting the enable to detection armed (the bench allows 2 us).
- In narrow mode the AGC steps on clipping of the 20 MS/s codes but raises the gain on the decimated power, so strong out-of-band power could be raised back into clipping. No case has such a signal.
- With two-stream short packets the design's SCO can lie more than 2 ppm from the model's (3 of 28 random draws, none in the suite).
- Some multipliers work on fewer than half of the cycles at the top rate, each for a reason in its unit page (front-end half-band, once-per-set products of the AGC and acquisition, the tracker, two detector groups).
- A chest priority read lets the tracker and the detector wait up to three cycles for an FD-buffer grant, which the `track` and `mimo` latency figures do not include.
