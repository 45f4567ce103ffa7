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

The specification, the shared definitions, the reference model, the testbench library and
every unit of the receive path are written, each unit with its own bench. The units are not
yet wired into `dvr_rx` beyond the register block: its ports are final and its APB
registers work, but the receive path is not connected, so the stream stays idle and
`rf_gain` follows `AGC.SEARCH_GAIN`. Wiring the single-stream path end to end and the
top-level tests are the next step.

| part | state | checked by |
|---|---|---|
| specification (`doc/`) | air interface, microarchitecture, ports, registers, record, test plan, design review | reStructuredText parse; worked example against the model |
| reference model (`model/`) | transmitter, channel, receiver with preemption and signal loss, case writer | `model/tests` (pytest) |
| testbench library (`dv/lib`) | transceiver, host and APB models, scoreboard, harness, port checker | `xcvr`, `host`, `top_reset` |
| common blocks | RAM wrappers, FIFO, complex multiplier, CORDIC, reciprocal, reciprocal square root | `common_*` |
| `dvr_regs` | APB4 register map, snapshot, counters, interrupt; wired in `dvr_rx` | `regs`, `top_reset` |
| `dvr_fe` | strobe rule, DC removal, saturation count, half-band decimator, NCO, slip | `fe` |
| `dvr_agc_det` | power, gain steps and saturation recovery, RSSI, delay-16 detection, plateau rules, re-arm rule, preemption and loss monitors | `agc_det` |
| `dvr_sync` | coarse and fine CFO through one CORDIC, 1-bit matched filter boundary, acquisition timeout | `sync` |
| `dvr_fft_win` | window buffer, symbol timer, placement, exponent, slips, overrun | `fft_win` |
| `dvr_fft` | radix-2^3 SDF pipeline, block scaling, overflow | `fft` |
| `dvr_fdbuf` | 8 slots per chain, ownership, three read ports, overrun | `fdbuf` |
| `dvr_chest` | legacy estimate, noise variance and SNR, cover removal, smoothing by SNR, pilots first | `chest` |
| `dvr_track` | pilot phase and SCO ramp, second-order loop, NCO correction, slips | `track` |
| `dvr_mimo_prep`, `dvr_coef_store`, `dvr_mimo_det` | sorted MMSE QR and D^-2 M^H, ordered cancellation, SINR | `mimo` |
| `dvr_demap` | piecewise-linear LLRs scaled by SINR | `demap` |
| `dvr_deint` | three-buffer deinterleaver and depuncturer | `deint` |
| `dvr_viterbi` | 64-state decoder, register exchange, one step per cycle | `viterbi` |
| `dvr_hdr` | header CRC-8, fields, support check, symbol count | `hdr` |
| `dvr_payload` | stream merge, descrambler, CRC-32, byte packing | `payload` |
| `dvr_pkt_ctrl` | packet table, causes, watchdog, record assembly, flushes | `pkt_ctrl` |
| `dvr_outbuf` | 8 KiB buffer, record staging, truncation, AXI4-Stream | `outbuf` |

Measured figures, each from the bench named (`make test` runs them all):

| figure | requirement | measured | bench |
|---|---|---|---|
| FFT error, rms per burst | at most 2 LSB | 0.28 to 0.46 LSB, worst burst 0.57 LSB | `fft` |
| FFT latency, last sample in to last bin out | inside the 220-cycle window and FFT budget | 84 cycles | `fft` |
| window and FFT latency, stream-training and data windows | at most 220 cycles | 215 cycles | `fft_win` |
| front-end latency | at most 30 cycles | 11 cycles (20 in narrow mode) | `fe` |
| tracker latency, symbol in FD buffer to phase and ramp out | at most 64 cycles | 54 cycles | `track` |
| detector SINR against the model, well-conditioned channels | within 0.5 dB | 0.008 dB (4x4), 0.017 dB (2x2) | `mimo` |
| prep input rate | one subcarrier per 2 x N_ss cycles | exactly 2 x N_ss | `mimo` |
| detector output rate with four streams | 192 cycles per symbol | 192 | `mimo` |
| fine boundary against the true T1 start, 50 ns multipath at 10 and 30 dB | within the unit's documented window (6 samples early to 0 late) | 1 to 2 samples early in 25 packets | `sync` |
| coarse CFO error at 10 dB, four chains | within 12 kHz (the unit's documented bound) | at most 5.7 kHz | `sync` |
| channel matrix cadence into prep | one subcarrier per 2 x N_ss cycles | exactly 2, 4, 6, 8 cycles for 1 to 4 streams | `chest` |
| Viterbi final traceback | at most 150 cycles | 69 cycles (depth 64), 101 (depth 96) | `viterbi` |
| Viterbi input stalls at one step per cycle, 10,000 steps | none | none at rates 1/2, 2/3, 3/4 | `viterbi` |
| truncated packet after the host stalls past 8 KiB | flagged, next packet complete | flagged with 3,968 bytes, next complete | `outbuf` |
| mutants killed or proved equivalent | every row, or a listed reason | 31 of 40 killed, 4 proved equivalent, 5 listed below | `make mutants`, `make equiv` |

## Build and test

The test command, which CI runs after installing SciPy and pytest:

```
make lint test elab mutants equiv
```

| target | what it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the large and small builds and on every unit |
| `make test` | every testbench under `dv/tb` on fixed seeds with assertions on, and the model's pytest suite; ends with `N passed, N failed` |
| `make elab` | Yosys (`read_slang`) on both builds and every unit, failing on any latch, combinational loop, undriven or multiply driven net |
| `make mutants` | applies every row of `dv/mutants/mutants.tsv` (deliberate test bugs) to a copy of the tree and runs the bench case named in the row, which must fail |
| `make equiv` | proves with eqy that each surviving mutant in `EQUIV_IDS` is equivalent to the original RTL; ends with `N passed, N failed` |
| `make regs` | regenerates `sw/dvr_regs.h` and the register tables from `sw/gen_regs.py` |

One test or a group of tests runs with `python3 dv/run_tests.py NAME...`, where a name
is matched as a prefix. Logs go to `build/tests/<case>/log.txt`.

Tools: Verilator 5.052, slang, Yosys with `read_slang`, eqy with SymbiYosys, Verible, Python
3.11 with NumPy, SciPy and pytest.

## Layout

| folder | contents |
|---|---|
| `rtl/` | the design, one module per file, with `dvr_large.f` and `dvr_small.f` |
| `dv/` | testbenches (`dv/tb`, each generating its inputs into the build folder), bound checkers (`dv/chk`), testbench library (`dv/lib`), mutant table and scripts (`dv/mutants`) |
| `model/` | the floating-point reference model (`dvr_model`) and its tests |
| `doc/` | the specification in reStructuredText, `doc/interface.rst` for ports and registers |
| `sw/` | the register header for software and its generator |

## Known issues

Each line names a failing test, a surviving mutant, a missed target or a missing feature,
and why. Tests and mutants listed by name still run in `make test` and `make mutants`, and
their failure is reported but does not fail the run.

Integration and features not built yet:
- The receive path is not wired into `dvr_rx`, so no packet is received at the top level.
  The top-level tests of the test plan (end to end, ordering, host stall, preemption, tone,
  latency) are not written, and `make coverage`, `make formal`, `make synth` and `make pnr`
  do not exist yet. No unit has been synthesized or timed, so 60 MHz rests on how the
  pipelines are split, not on a timing report.
- `dvr_mimo_det` takes the received vector on plain ports, not through the FD-buffer read
  interface, and `dvr_hdr` takes the chain mask from the live configuration rather than the
  packet's snapshot.

Missed budgets, measured by the bench named:
- `dvr_mimo_prep` latency is 100 to 124 cycles against the 40 of the budget, and
  `dvr_mimo_det` latency 34 against 24 (`mimo`), which moves the worst-case prep finish from
  about 490 to about 574 cycles after the last sample.
- `dvr_fft_win` meets 220 cycles for stream-training and data windows (215), but T1 and T2
  take 374 cycles (494 in narrow mode) because they cannot start before the fine boundary,
  and windows queued behind a late header result take up to 381 cycles (`fft_win`).
- The prep step stages and `dvr_rsqrt` use 24 x 24 and 18 x 22 multipliers, above the one
  16 x 16 multiplier per stage that the clock allows, and are untimed.

- With smoothing on, `dvr_chest` sends the pilot channels only after its whole smoothing
  pass, 244 cycles after the last training slot in the large build against the 32-cycle
  budget (`chest`).
- If a detection comes within about 40 samples of the end of the short training, the
  coarse boundary can come out late, because the correlator refills after the detection's
  gain change (found by reasoning in `dvr_agc_det`, no test yet).

Model:
- The model's four-stream 64-QAM round trips at 30 dB in 50 ns Rayleigh fading fail in 4
  of the 212 round-trip cases (basic mode, MCS 6 and 7), kept as strict expected failures in
  `model/tests/test_roundtrip.py`. At 50 dB all decode. The requirement of bit-exact
  payloads at 30 dB is therefore not shown for four streams at MCS 6 and 7.
- The model's post-detection SINR is about 3 dB optimistic at high SNR, because the noise
  variance leaves out the channel-estimation error.
- The stray-trigger case at 3 dB SNR decodes for seed 3, but 2 of 10 other seeds lose the
  real packet.

Surviving mutants (deliberate test bugs in `dv/mutants/mutants.tsv`):
- `M005`: equivalent by inspection (the extra loop pass writes past the array and is dropped); eqy did not finish within 3 minutes.
- `M023`: likely equivalent (a buffer's drop flag is cleared when it fills), but eqy compares the flag register by register and reports the different reset value, so the argument needs a proof from reset.
- `M032`: equivalent by inspection (training indices never exceed 3, so the wider index selects the same entry); eqy did not finish within 3 minutes.
- `M034`: equivalent by inspection (the wider part-select is truncated by the 3-bit cast); eqy did not finish within 3 minutes.
- `M037`: clearing a new entry's header fields to ones instead of zeros is not seen, most likely because records without a header mask the field; not yet analysed, and eqy did not finish within 3 minutes.

Other weaknesses:
- Verilator is two-state, so the checkers' unknown-value assertions cannot fire; a missing
  reset is found only through the random initial state.
- Counter saturation at 2^32 is proved by k-induction in a SymbiYosys run in `dv/tb/regs`, which
  CI does not run, and is not simulated.
- After a slip insert the front end emits the repeated sample set one cycle after the
  original, so a reader of the derotated samples must accept one set per cycle.
