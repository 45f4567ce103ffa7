#!/usr/bin/env python3
"""Case folders and plan.txt of one top-level scenario, from the reference model."""

import itertools
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "model"))
from dvr_model import cases, channel, phy, sync, tx  # noqa: E402

# Output buffer words, and the words a record takes and reserves
BUFFER_WORDS = 2048
RECORD_WORDS = 8
CYCLES_PER_SAMPLE = 3
LENGTH_MAX = 4095
SLIP_LENGTH = 1500
# Steps of the receiver's sliding-window Viterbi decoders
TRACEBACK_DEPTH = 96


def single(seed, mcs, length, sgi=0, narrow=0, nss=1, extra=()):
    settings = [f"mcs={mcs}", f"length={length}", f"sgi={sgi}", f"narrow={narrow}", f"nss={nss}"]
    return dict(name="single", seed=seed, settings=settings + list(extra))


def one_symbol_length(nss, mcs=7):
    """Longest payload that fits one data symbol."""
    ndbps = phy.MCS_TABLE[mcs].ndbps
    return (nss * ndbps - phy.TAIL_BITS * nss) // 8


def smoke(chains, streams):
    return [single(101, 0, 100), single(108, 7, 100)]


def mcs(chains, streams):
    # One packet per MCS, with both guards, both modes and lengths from 5 to 4,095
    rows = [(0, 0, 0, 5), (1, 1, 1, 37), (2, 0, 1, 200), (3, 1, 0, 513), (4, 0, 0, 1000),
            (5, 1, 1, 64), (6, 1, 0, 301), (7, 0, 1, 100), (7, 1, 0, LENGTH_MAX)]
    return [single(200 + i, m, length, sgi, narrow) for i, (m, sgi, narrow, length) in enumerate(rows)]


def mcs_full(chains, streams):
    # With two chains a few 64-QAM draws at 30 dB fade too deep for the model
    # itself, and those are redrawn, because the payload is compared with it
    product = itertools.product(range(8), (0, 1), (0, 1), (5, 100, 1500, LENGTH_MAX))
    entries = [single(300 + i, m, length, sgi, narrow)
               for i, (m, sgi, narrow, length) in enumerate(product)]
    for entry in entries:
        entry["redraw"] = 3
    return entries


def header_errors(chains, streams):
    return [dict(name="hdr_crc_fail", seed=401, causes=[2, 0]),
            dict(name="unsupported", seed=402, settings=["kind=mcs"], causes=[3, 0]),
            dict(name="unsupported", seed=403, settings=["kind=ldpc"], causes=[3, 0]),
            dict(name="unsupported", seed=404, settings=["kind=seed"], causes=[3, 0]),
            dict(name="unsupported", seed=405, settings=["kind=streams"], causes=[3, 0])]


def back_to_back(chains, streams):
    # Packets 2 us apart, the re-arm time, under random backpressure and without
    gap = 40
    return [dict(name="burst", seed=501, ready=350,
                 settings=["count=6", f"gap={gap}", "length=300", "mcs=5"]),
            dict(name="burst", seed=502,
                 settings=["count=4", f"gap={gap}", "length=1000", "mcs=2", "sgi=1"]),
            dict(name="burst", seed=503, ready=500,
                 settings=["count=4", f"gap={gap}", "length=120", "mcs=6", "narrow=1"])]


def stall_8k(chains, streams):
    # The host holds off until the second of three 4,095-byte packets has been
    # decoded. The first packet and its record fill 1,032 words, the second
    # reserves its record, and a payload word goes in only while 8 unreserved
    # words remain after it, which leaves 1,000 words for the second packet.
    words = -(-LENGTH_MAX // 4)
    kept = BUFFER_WORDS - (words + RECORD_WORDS) - RECORD_WORDS - RECORD_WORDS
    kept_bytes = 4 * kept

    def adjust(case, expected):
        expected[1].truncated = (kept_bytes, kept_bytes)
        return dict(stall=CYCLES_PER_SAMPLE * (expected[1].air[1] + 600))

    return [dict(name="burst", seed=601, adjust=adjust, drain=60000,
                 settings=["count=3", "gap=2000", f"length={LENGTH_MAX}", "mcs=7"])]


def buffer_rule(stall):
    """adjust function that applies the output buffer's rules while the host holds off.

    Each detection reserves its record's 8 words if 8 unreserved words are free and is
    otherwise lost, leaving no record. A payload word goes in only while 8 unreserved words
    remain after it. Payload and record are taken as written 1,200 cycles after the
    packet's last sample, or at the acquisition timeout, and the host reads one word per
    cycle once the stall is over.
    """
    def adjust(case, expected):
        events = []
        for index, e in enumerate(expected):
            detected = CYCLES_PER_SAMPLE * (e.start + phy.STF_LEN)
            if e.air is not None:
                done = CYCLES_PER_SAMPLE * e.air[1] + 1200
            else:
                done = detected + CYCLES_PER_SAMPLE * sync.SyncConfig().window
            events += [(detected, 0, index), (done, 1, index)]
        written = reserved = lost = 0
        clock = 0
        dropped = set()
        for time, kind, index in sorted(events):
            if time > stall:
                written -= min(written, time - max(clock, stall))
            clock = time
            unreserved = BUFFER_WORDS - written - reserved
            if kind == 0:
                if unreserved < RECORD_WORDS:
                    dropped.add(index)
                    lost += 1
                else:
                    reserved += RECORD_WORDS
            elif index not in dropped:
                words = -(-len(expected[index].payload) // 4)
                kept = max(0, min(words, unreserved - RECORD_WORDS))
                if kept < words:
                    expected[index].truncated = (4 * kept, 4 * kept)
                written += kept + RECORD_WORDS
                reserved -= RECORD_WORDS
        for index in sorted(dropped, reverse=True):
            del expected[index]
        return dict(lost=lost)

    return adjust


def stall_2ms(chains, streams):
    # 64-byte packets back to back while the host holds off for 2 ms. The forty
    # packets take 960 words, so the buffer never fills and no detection is lost.
    return [dict(name="burst", seed=611, stall=120000, drain=60000, adjust=buffer_rule(120000),
                 settings=["count=40", "gap=40", "length=64", "mcs=4"])]


def stall_full(chains, streams):
    # Five 4,095-byte packets while the host holds off past the fourth. The second
    # is truncated to 4,000 bytes, the third keeps its record and no payload, the
    # fourth finds no record space and is a lost detection, and the fifth comes
    # after the host has drained the buffer.
    count, gap = 5, 2000

    def adjust(case, expected):
        stall = CYCLES_PER_SAMPLE * (expected[3].air[1] + 600)
        overrides = buffer_rule(stall)(case, expected)
        return dict(overrides, stall=stall)

    return [dict(name="burst", seed=621, adjust=adjust, drain=60000,
                 settings=[f"count={count}", f"gap={gap}", f"length={LENGTH_MAX}", "mcs=7"])]


def order(chains, streams):
    causes = [0, 1, 0, 1, 0]
    seeds = (2, 2) if chains > 2 else (9, 15)
    return [dict(name="order", seed=seeds[0], causes=causes),
            dict(name="order", seed=seeds[1], causes=causes, settings=["narrow=1"])]


def short_guard(chains, streams):
    # With one stream the first data windows lie ahead of the header result
    rows = [(7, 0, one_symbol_length(1)), (3, 1, one_symbol_length(1, 3)), (0, 0, 5),
            (5, 0, 100), (7, 1, 200), (1, 0, 700)]
    return [single(700 + i, m, length, 1, narrow) for i, (m, narrow, length) in enumerate(rows)]


def latency_rows(streams, full):
    counts = range(1, streams + 1) if full else sorted({1, streams})
    guards = (0, 1) if full else (1,)
    widths = (0, 1) if full else (0,)
    for nss, sgi, narrow in itertools.product(counts, guards, widths):
        for length in (one_symbol_length(nss), LENGTH_MAX):
            yield nss, sgi, narrow, length


def latency(chains, streams, full=False):
    # Full-rank 64-QAM needs 40 dB to decode in the model on most draws, and the
    # figure is timing, so the draws it cannot decode are redrawn
    entries = [single(800 + i, 7, length, sgi, narrow, nss, ["snr=40"])
               for i, (nss, sgi, narrow, length) in enumerate(latency_rows(streams, full))]
    for entry in entries:
        entry["redraw"] = 5
    return entries


def latency_full(chains, streams):
    return latency(chains, streams, full=True)


def narrow_mcs7_long(chains, streams, phase=0):
    # The last two packets of latency_full with their seeds and redraws, on one
    # half-band phase. The second follows the first with no front-end restart
    # between them, so the harness alone keeps the phase that the model takes.
    rows = list(latency_rows(streams, full=True))
    entries = []
    for length in (one_symbol_length(streams), LENGTH_MAX):
        index = rows.index((streams, 1, 1, length))
        entry = single(800 + index, 7, length, 1, 1, streams, ["snr=40", f"phase={phase}"])
        entry["redraw"] = 5
        entries.append(entry)
    return entries


def narrow_mcs7_long_second(chains, streams):
    return narrow_mcs7_long(chains, streams, phase=1)


def high_snr(chains, streams):
    # Packets 40 dB above the noise, with quiet air between them
    return [dict(name="burst", seed=851, settings=["count=3", "gap=1000", "snr=40", "mcs=5"]),
            single(852, 7, 300, 1, 1, extra=["snr=40"])]


def preempt(chains, streams):
    # Packets 10 dB and 20 dB stronger arriving in the middle of the payload. The
    # 20 dB one clips the converter until the gain steps down.
    return [dict(name="preempt", seed=1001, causes=[4, 0], settings=["rise=10", "at=0.5"]),
            dict(name="preempt", seed=1002, causes=[4, 0],
                 settings=["rise=20", "at=0.5", "mcs=2", "length=600"])]


def tone(chains, streams):
    # A 1 ms tone 10 dB above the noise, then a packet
    return [dict(name="tone", seed=1011, causes=[1, 0],
                 settings=["tone_len=20000", "tone_inr=10", "tone_freq=1e6"])]


def beamformed(chains, streams):
    # Beamformed packets from four antennas, up to 6 dB above the preamble
    rows = [(1, 7, 300), (1, 3, 1000), (min(2, streams), 7, 300), (min(2, streams), 5, 64)]
    entries = [single(1020 + i, mcs, length, nss=nss, extra=["bf=1", "n_tx=4"])
               for i, (nss, mcs, length) in enumerate(rows)]
    for entry in entries:
        entry["redraw"] = 3
    return entries


def cover_cancel(chains, streams):
    # The first stream-training symbol cancels on every chain whose cover row
    # differs from the first, while the later training symbols and the data add
    # up there. The paths of this channel lie up to 12 samples apart, and the
    # model's T1 window, taken from the last legacy copy, then lets 1 to 3 samples
    # of the next symbol into stream 0's windows, so the model decodes 16-QAM but
    # not 64-QAM. With four streams at MCS 4 that leak spoils about three draws in
    # four, at any SNR, so the search for a decodable draw runs longer.
    counts = sorted({2, streams})
    entries = [single(1040 + i, mcs, 400, nss=nss, extra=["channel=cover"])
               for i, (nss, mcs) in enumerate((n, m) for n in counts for m in (3, 4))]
    for entry in entries:
        entry["redraw"] = 12
    return entries


def max_packet(chains, streams):
    # The longest four-stream packet, from the design review, timed like latency
    entry = single(1060, 7, LENGTH_MAX, sgi=1, nss=streams)
    entry["redraw"] = 20
    return [entry]


def late_detect(chains, streams):
    # A stray burst times out while the packet's short training is under way, so
    # the packet is taken at the timeout, 140 and 120 samples into its short training
    return [dict(name="stray_trigger", seed=1070 + i, causes=[1, 0],
                 settings=["snr=30", "mcs=4", "length=300", f"left={left}"])
            for i, left in enumerate((20, 40))]


def stray(chains, streams):
    # Stray-trigger seeds at 3 dB. The model loses some packets for lack of a
    # plateau in their own short training, so every record comes from the model.
    return [dict(name="stray_trigger", seed=seed, causes="model") for seed in range(1, 7)]


def false_trigger_drain(chains, streams):
    # The review's first case: a multi-stream MCS 7 short-guard packet still decodes
    # when a false trigger, detected as soon as detection re-arms, closes early.
    # Full-rank 64-QAM needs 40 dB in the model on most draws, as in latency. The
    # lone short training finds no T2 and closes with an acquisition timeout.
    seed, snr = (1090, 40) if chains > 2 else (9, 30)
    return [dict(name="order", seed=seed, causes=[0, 1, 0, 1, 0], redraw=10,
                 settings=[f"nss={streams}", "mcs=7", "sgi=1", "length=1000", "after=0",
                           f"snr={snr}"])]


def saturation(chains, streams):
    # Packets 30 dB over the AGC target, each followed by one at the usual level.
    # The strong ones keep the usual noise floor, because the transceiver plays
    # each case's noise between the cases.
    strong = ["level=10", "snr=70"]
    return [single(1101, 2, 100, extra=strong), single(1102, 3, 300),
            single(1103, 5, 100, narrow=1, extra=strong), single(1104, 5, 300, narrow=1)]


def saturation_narrow(chains, streams):
    # Narrow mode alone: a packet 30 dB over the AGC target and one 50 dB over it,
    # whose short training still clips after the first step, each followed by
    # one at the usual level on the same noise floor
    return [single(1105, 2, 100, narrow=1, extra=["level=10", "snr=70"]),
            single(1106, 3, 300, narrow=1),
            single(1107, 4, 200, narrow=1, extra=["level=30", "snr=90"]),
            single(1108, 5, 300, narrow=1)]


def preempt_loss(chains, streams, arrival=None):
    # A packet 20 dB stronger arrives in the long training of a short one, timed
    # so that the short packet's fine boundary comes while the preempting
    # detection is in flight. The short packet ends under the stronger one, whose
    # signal then vanishes half way through its payload, which must still close
    # it with cause 5.
    first_length, length, mcs = 100, 400, 3
    total = tx.packet_samples(first_length, mcs, 1)
    data = phy.PREAMBLE_LEN + phy.n_ltf(1) * phy.SYM_LONG
    offset = arrival if arrival is not None else PREEMPT_LOSS_ARRIVAL[chains]
    return [dict(name="preempt", seed=1240, causes=[4, 5],
                 settings=["rise=20", f"at={(offset - data) / (total - data):.6f}", "lost=0.5",
                           f"first_length={first_length}", f"mcs={mcs}", f"length={length}"])]


# Arrival of the stronger packet in samples after the first one's start, per
# chain count. The decision must come 1 or 2 cycles before the first packet's
# boundary, which the two builds reach at different sets.
PREEMPT_LOSS_ARRIVAL = {2: 294, 4: 292}


def clipping_draw(seed, settings, chains, streams, gap, draws=5):
    # First seed (seed, seed + 1000, ...) whose interferer comes within 6 dB of
    # full scale on its strongest chain before the first packet. Its flat Rayleigh
    # gains put the two-chain narrow-mode draw of seed 1151 13 dB under, where it
    # never clips at the search gain.
    for draw in range(draws):
        case = cases.build("burst", seed + 1000 * draw,
                           settings + [f"n_rx={chains}", f"streams={streams}"])
        power = np.mean(np.abs(case.samples[:, :gap]) ** 2, axis=1)
        if 10 * np.log10(np.max(power)) >= -6:
            return seed + 1000 * draw
    raise ValueError(f"no draw from seed {seed} clips at the search gain")


def interferer_dc(chains, streams):
    # A continuous OFDM interferer 6 dB under full scale at the search gain, which
    # clips there and keeps the gain stepped down between packets, with packets
    # 16 dB above it at 30 dB SNR. The runs add a DC offset in the transceiver.
    gap = 4000
    settings = ["count=3", f"gap={gap}", "level=10", "snr=30", "interferer_inr=14",
                "interferer_freq=1e6", "mcs=3", "length=300"]
    return [dict(name="burst", seed=clipping_draw(seed, settings + extra, chains, streams, gap),
                 redraw=3, settings=settings + extra)
            for seed, extra in ((1150, []), (1151, ["narrow=1"]))]


def singular(chains, streams):
    # Column 1 of the channel nearly equals column 0 on subcarriers 9 to 15
    counts = sorted({2, streams})
    return [single(1110 + i, 1, 300, nss=nss, extra=["channel=singular"])
            for i, nss in enumerate(counts)]


def signal_loss(chains, streams):
    # The packet vanishes part way through its payload, and the next one follows
    # 2 us after the close (rest counts narrow-mode samples in narrow mode)
    return [dict(name="signal_loss", seed=1121, causes=[5, 0], settings=["mcs=3", "length=800"]),
            dict(name="signal_loss", seed=1122, causes=[5, 0],
                 settings=["mcs=6", "length=1500", "at=0.3", "narrow=1", "rest=20"])]


def early_loss(chains, streams):
    # The signal vanishes after the detection and before the fine boundary, 120
    # samples into the short training and 40 samples into T1 (narrow mode as
    # well), which closes on the acquisition timeout, and the next packet decodes
    rows = [(1125, 120, 0), (1126, 232, 0), (1127, 232, 1)]
    return [dict(name="signal_loss", seed=seed, causes=[1, 0], redraw=3,
                 settings=["mcs=3", "length=300", f"lost_at={lost_at}", f"narrow={narrow}"])
            for seed, lost_at, narrow in rows]


def slip(chains, streams):
    # BPSK packets at +-40 ppm and +-200 kHz, long enough for several slips
    rows = [(40, 200e3), (-40, -200e3), (40, -200e3), (-40, 200e3)]
    return [single(1130 + i, 0, SLIP_LENGTH, extra=[f"sco={sco}", f"cfo={cfo:g}"])
            for i, (sco, cfo) in enumerate(rows)]


def header_rules(chains, streams):
    return [dict(name="unsupported", seed=1141 + i, settings=[f"kind={kind}"], causes=[3, 0])
            for i, kind in enumerate(("mcs8", "stbc", "bw40", "length4"))]


def one_chain(chains, streams):
    # With only chain 0 enabled, two streams break the chain rule in both
    # builds, and the one-stream packet after it decodes on that chain alone
    return [dict(name="unsupported", seed=1145, settings=["kind=streams", "mask=0x1"],
                 causes=[3, 0])]


def chain_mask(chains, streams, mask=0x1):
    # One packet on the chains of CHAIN_MASK, with as many streams as chains
    nss = bin(mask).count("1")
    entry = single(1210 + mask, 4 if nss == 1 else 3, 300, nss=nss, extra=[f"mask={mask:#x}"])
    entry["redraw"] = 5
    return [entry]


def mcs_streams(chains, streams):
    # Every MCS with 2 to NUM_STREAMS streams, guards and modes alternating, and
    # lengths of 100 to 103 bytes for every tkeep of the last beat. At 40 dB, as
    # in latency, the model decodes full-rank 64-QAM on most draws.
    entries = []
    for nss in range(2, streams + 1):
        for mcs in range(8):
            entry = single(1160 + len(entries), mcs, 100 + mcs % 4, sgi=(mcs + nss) % 2,
                           narrow=int(mcs % 4 == nss), nss=nss, extra=["snr=40"])
            entry["redraw"] = 5
            entries.append(entry)
    return entries


def sco_study(chains, streams, draws=50, counts=None, picks=None):
    # Short packets as in mcs_streams at 30 to 40 dB with the clock offset spread
    # over +-40 ppm, for the record SCO against the true offset (outside CI).
    # counts and picks take some stream counts and draws only.
    entries = []
    for nss in counts or range(1, streams + 1):
        for draw in picks or range(draws):
            mcs = draw % 8
            sco = -40 + 80 * draw / (draws - 1)
            entry = single(1300 + 100 * nss + draw, mcs, 100 + mcs % 4, sgi=(mcs + nss) % 2,
                           narrow=int(mcs % 4 == nss), nss=nss,
                           extra=[f"snr={30 + draw % 11}", f"sco={sco:.4f}"])
            entry["causes"] = "model"
            entries.append(entry)
    return entries


def training_flush(case, expected):
    """adjust function that wants the first record closed in the stream training.

    The close must come at least 10 samples after the header result and before
    the first data window, so that the record carries the header and no data
    symbol, and the model's close must keep that margin on both sides.
    """
    from dvr_model import rx
    sent = case.sent[0]
    scale = 2 if case.narrow else 1
    config = rx.RxConfig(n_chains=case.n_chains, n_streams=case.n_streams,
                         chain_mask=case.chain_mask, narrow=case.narrow)
    close = next(iter(rx.receive(case.samples, config))).end
    header_ready = sent.start + sent.info.offsets["training"] - 1 + scale * rx.header_delay(scale)
    data = sent.start + sent.info.offsets["data"]
    if not header_ready + 10 * scale <= close <= data - 10 * scale:
        raise ValueError(f"the close at sample {close} is not in the stream training "
                         f"between the header result at {header_ready} and the data at {data}")
    if expected[0].result[1] != 1 or expected[0].n_sym != 0:
        raise ValueError(f"the model's first record is {expected[0].result} with "
                         f"{expected[0].n_sym} data symbols")
    expected[0].flush = "training"


def sco_part(chains, streams, nss=1):
    # Twelve of the study's draws with one stream count, evenly spread over its
    # clock offsets, which also covers every MCS and most SNR points
    return sco_study(chains, streams, counts=[nss], picks=[round(i * 49 / 11) for i in range(12)])


def sco_draw(chains, streams, nss=2, draw=31):
    # One draw of the study on its own. The default is the two-stream MCS 7 packet
    # at 39 dB that the former 64-step Viterbi window lost.
    return sco_study(chains, streams, counts=[nss], picks=[draw])


def preempt_phases(chains, streams):
    # A packet 10 dB stronger arrives 20 samples into the long training, the
    # header and the stream training of a two-stream packet. The preempt case
    # places the arrival at a fraction of the payload, which is negative here.
    # These closes all come before the header result, so their records carry
    # no header. The last arrival, in narrow mode 60 samples into the stream
    # training, closes after the header result and before the first data
    # window, and its record must show the stream training.
    length, mcs, nss = 300, 2, 2
    total = tx.packet_samples(length, mcs, nss)
    data = phy.PREAMBLE_LEN + phy.n_ltf(nss) * phy.SYM_LONG
    arrivals = (phy.STF_LEN + 20, phy.STF_LEN + phy.LTF_LEN + 20, phy.PREAMBLE_LEN + 20)
    entries = [dict(name="preempt", seed=1190 + i, causes=[4, 0], redraw=3,
                    settings=["rise=10", f"at={(arrival - data) / (total - data):.6f}", f"mcs={mcs}",
                              f"length={length}", f"nss={nss}"])
               for i, arrival in enumerate(arrivals)]
    arrival = phy.PREAMBLE_LEN + 60
    entries.append(dict(name="preempt", seed=1193, causes=[4, 0], redraw=3, adjust=training_flush,
                        settings=["rise=10", f"at={(arrival - data) / (total - data):.6f}",
                                  f"mcs={mcs}", f"length={length}", f"nss={nss}", "narrow=1"]))
    return entries


def reset(chains, streams):
    return [single(901, 2, 100)]


def preempt_estimate(chains, streams):
    # A packet 10 dB stronger arriving 50 to 150 samples after the first data
    # symbol, so that the flush lands while the chest's estimate pass is still
    # sending subcarriers to prep. The first packet's tail lies only 10 dB under
    # the second, so with four streams the model decodes the second packet on
    # few draws, and the search keeps the arrival while it redraws. The model
    # decodes with the receiver's window, because at this margin full traceback
    # decoded draws that the former 64-step window could not. A draw must also
    # decode with the second packet 1 dB weaker. Without that rule the search
    # took a draw whose payload turned on the detection order of one
    # subcarrier, where two columns tie to 0.6 % and the design's fixed point
    # picks the other one.
    rise = 10
    settings = [f"rise={rise}", "mcs=3", "length=400", f"nss={streams}"]
    probe = cases.build("preempt", 1200, settings + ["at=0", f"n_rx={chains}",
                                                     f"streams={streams}"])
    info = probe.sent[0].info
    payload = info.n_samples - info.offsets["data"]
    offsets = (90, 110) if streams == 2 else (50, 70, 90, 110, 150)
    return [dict(name="preempt", seed=1200 + (offset + 30) // 20, causes=[4, 0], redraw=24,
                 traceback_depth=TRACEBACK_DEPTH, margin=[f"rise={rise - 1}"],
                 settings=settings + [f"at={(offset + 0.5) / payload:.6f}"])
            for offset in offsets]

# Samples kept between a disabling write and every event that changes the record
DISABLE_MARGIN = 25


def disabled_close(point):
    """adjust function that puts the model's record closed at the disabling write in place.

    The write lands about a sample after the one it is timed on. The close must
    keep DISABLE_MARGIN samples from every event that changes the record, and
    fall where point wants it: in the short training before the falling edge,
    in the long training before the fine estimate, in the header after it and
    before the first tracker report, or in the payload after the stream SINR.
    """
    def adjust(case, expected):
        close = case.writes[0][0] + 1
        record, events = cases.closed_first(case, close, cases.CAUSE_DISABLED)
        times = [events[key] for key in ("detection", "falling_edge", "fine_join", "header",
                                         "tracked", "sinr") if events.get(key) is not None]
        times += events.get("windows", []) + events["reports"]
        near = [t for t in times if abs(close - t) < DISABLE_MARGIN]
        if near:
            raise ValueError(f"the close at sample {close} lies within {DISABLE_MARGIN} samples "
                             f"of the events at {near}")
        wanted = {
            "short": events["detection"] < close < events["falling_edge"],
            "long": events["falling_edge"] < close < events["fine_join"],
            "header": events["fine_join"] < close < min(events["tracked"], events["header"]),
            "payload": events.get("sinr") is not None and events["sinr"] < close,
        }
        if not wanted[point]:
            raise ValueError(f"the close at sample {close} is not in the {point} part, "
                             f"events {events}")
        record.flush = "payload" if point == "payload" else "acquisition"
        expected[0] = record

    return adjust


def disable(chains, streams):
    # CTRL.ENABLE cleared in the short training, the long training, the header
    # and the payload of a packet, and once after a packet's last sample while it
    # drains, which must then decode. Each time the enable is set again after
    # the packet has left the air, and a packet 2 us later must decode. The
    # payload case also writes CTRL unchanged in the second packet's payload.
    # A carrier offset of 100 kHz tells the coarse, fine and missing estimates apart.
    # The payload close falls half way between a data window's end and the
    # tracker's report of the symbol before, because the rate still moves by up
    # to 4 ppm from one symbol to the next there.
    short = ["mcs=3", "length=300", "cfo=1e5"]
    data = phy.PREAMBLE_LEN + phy.n_ltf(2) * phy.SYM_LONG
    payload = ["mcs=3", "length=1000", "nss=2", "cfo=1e5", "rewrite=0.5",
               f"off={data + 20 * phy.SYM_LONG + 47}"]
    entries = [dict(name="disable", seed=1250 + i, redraw=3, adjust=disabled_close(point),
                    settings=short + [f"off={off}"])
               for i, (point, off) in enumerate((("short", 120), ("long", phy.STF_LEN + 100),
                                                 ("header", 450)))]
    entries.append(dict(name="disable", seed=1253, redraw=3, adjust=disabled_close("payload"),
                        settings=payload))
    entries.append(dict(name="disable", seed=1254, redraw=3,
                        settings=["mcs=7", "length=1500", "cfo=1e5", "past=60"]))
    return entries


def two_path(chains, streams, count=20):
    # MCS 5 to 7 over the fixed two-path channel, offsets drawn on one seed. About one
    # packet in ten had its T1 window start after the strongest path.
    rng = np.random.default_rng(1400)
    entries = []
    for index in range(count):
        mcs = int(rng.integers(5, 8))
        length = int(rng.integers(100, 401))
        cfo = rng.uniform(-150e3, 150e3)
        sco = rng.uniform(-20, 20)
        entries.append(single(1400 + index, mcs, length,
                              extra=["channel=two_path", "snr=38.6", f"cfo={cfo:.0f}",
                                     f"sco={sco:.3f}"]))
    return entries


def unfollowed_tail(chains, streams):
    # A loud packet fails its header CRC, and its body goes on long after the close.
    # Quieter packets follow, each 300 samples after the one before, and every one
    # must give exactly one record.
    return [dict(name="hdr_crc_fail", seed=1420, causes=[2, 0, 0, 0, 0],
                 settings=["first_level=-20", "first_mcs=0", "first_length=300", "level=-34",
                           "snr=30", "gap=300", "follow=4", "spread=1", "mcs=2"])]


def late_chain_mask(chains, streams):
    # Chains 0 and 1 on, then chain 0 dropped 117 to 123 samples into a short
    # packet's short training. The packet closes with cause 7 and is detected again
    # on chain 1, where it decodes, and the next packet decodes on both chains.
    return [dict(name="disable", seed=1430 + offset, adjust=late_mask_close,
                 settings=["mask=0x3", "mcs=3", "length=32", "snr=32", "channel=flat",
                           f"flip={1 << cases.CTRL_CHAIN_MASK_LSB:#x}", f"off={117 + offset}"])
            for offset in range(7)]


def late_mask_close(case, expected):
    """adjust function for late_chain_mask: the close, then the packet on chain 1 alone."""
    from dataclasses import replace as copy_case
    close = case.writes[0][0] + 1
    record, _ = cases.closed_first(case, close, cases.CAUSE_DISABLED)
    record.flush = "acquisition"
    alone = copy_case(case, chain_mask=case.chain_mask & ~1)
    again = cases.expected_from_receiver(alone, candidates=True)[0]
    if again.result[0] != cases.CAUSE_NONE or again.start != record.start:
        raise ValueError(f"the model does not decode the packet on chain 1: {again.result}")
    expected[:1] = [record, again]


def restart_history(chains, streams, flip=cases.CTRL_ENABLE):
    # A long run with a preemption, then a CTRL write two-thirds into the next
    # packet's data (ENABLE cleared, NARROW or a chain toggled) and a packet that
    # decodes. The write comes some 50,000 samples after the enable, where the
    # window unit's count is large.
    history = dict(name="preempt", seed=1440, causes=[4, 0],
                   settings=["rise=10", "at=0.85", "mcs=2", "length=300", "first_mcs=0",
                             "first_length=2000"])
    data = phy.PREAMBLE_LEN + phy.n_ltf(1) * phy.SYM_LONG
    symbols = phy.n_sym(1000, 3, 1)
    write = data + int(2 * symbols / 3) * phy.SYM_LONG + 47
    changed = dict(name="disable", seed=1441, redraw=3, adjust=disabled_close("payload"),
                   settings=["mcs=3", "length=1000", "cfo=1e5", f"off={write}", f"flip={flip:#x}"])
    return [history, changed]


def restart_narrow(chains, streams):
    return restart_history(chains, streams, cases.CTRL_NARROW)


def restart_mask(chains, streams):
    return restart_history(chains, streams, 2 << cases.CTRL_CHAIN_MASK_LSB)


def closed_then_decoded(first_causes):
    """adjust function that wants the first packet closed with one of first_causes
    and every packet after it decoded."""
    def adjust(case, expected):
        got = [e.result[0] for e in expected]
        if not got or got[0] not in first_causes:
            raise ValueError(f"the model closes the first packet with {got[:1]}, "
                             f"the case needs one of {list(first_causes)}")
        cases.check_decoded(case, expected[1:], [cases.CAUSE_NONE] * (len(case.sent) - 1))

    return adjust


def flush_chest(chains, streams):
    # The signal vanishes in T2 or the header with PKT.LOSS_TIME 1 to 3, so that
    # the loss flush falls near the cycle in which T2's slot completes. The next
    # packet starts 600 samples after the vanish (rest counts from the default close).
    rest = 600 - 16 * 10 - 32
    entries = []
    for loss_time in (1, 2, 3):
        for lost_at in range(300, 481, 12):
            entries.append(dict(name="signal_loss", seed=2000 + len(entries), causes="model",
                                adjust=closed_then_decoded((1, 2, 5)),
                                settings=["mcs=2", "length=300", "snr=30", "channel=flat",
                                          f"loss_time={loss_time}", f"lost_at={lost_at}",
                                          f"rest={rest}"]))
    return entries


def flush_track(chains, streams):
    # Packet B, 10 dB stronger, starts 0 to 15 samples after the start of one of
    # packet A's data symbols, so that its preemption lands near the cycle in
    # which one of A's data slots reaches the tracker
    data = phy.PREAMBLE_LEN + phy.n_ltf(1) * phy.SYM_LONG
    payload = phy.n_sym(40, 0, 1) * phy.SYM_LONG
    symbol = 6
    return [dict(name="preempt", seed=2100 + offset, causes=[4, 0], redraw=3,
                 settings=["rise=10", "level=-55", "first_mcs=0", "first_length=40", "mcs=2",
                           "length=60", f"at={(symbol * phy.SYM_LONG + offset + 0.5) / payload:.6f}"])
            for offset in range(16)]


def window_restored(case, expected):
    """adjust function for acq_window: ACQ goes back to its reset value after the
    burst's detection, so the packet after it takes the model's default window."""
    from dataclasses import replace as copy_case
    if [e.result[0] for e in expected[:1]] != [cases.CAUSE_ACQ_TIMEOUT]:
        raise ValueError(f"the model gives {expected[0].result} for the burst")
    later = cases.expected_from_receiver(copy_case(case, acquisition=None), candidates=True)
    cases.check_decoded(case, later, [cases.CAUSE_ACQ_TIMEOUT, cases.CAUSE_NONE])
    expected[1:] = later[1:]
    burst_end = case.sent[0].start + phy.STF_LEN
    case.writes = [(burst_end + 40, cases.ACQ_ADDRESS, cases.ACQ_RESET, -1)]


def acq_window(chains, streams):
    # ACQ.WINDOW 0 and 1: a lone short training at 30 dB times out at once, and a
    # packet starting at the burst's timeout under the reset window decodes
    return [dict(name="stray_trigger", seed=2150 + window, causes="model",
                 adjust=window_restored,
                 settings=["snr=30", "mcs=4", "length=300", "stray_len=160", "left=160",
                           f"acq_window={window}"])
            for window in (0, 1)]


def live_pkt(kind, value, vanish=None, restore=None):
    """adjust function that writes PKT once the first packet is on air.

    The write waits for STATUS.ON_AIR from 20 samples into the packet. With
    vanish (samples after the packet's start) the packet must leave the air by
    the snapshot's loss rule, 16 x LOSS_TIME samples after the vanish plus at
    most the 32-sample power average and 8 samples of reporting. PKT goes back
    to its reset value restore samples after the packet's start, or after the
    close window.
    """
    def adjust(case, expected):
        start = case.sent[0].start
        written = value if kind < 0 else cases.PKT_RESET & ~(0xFF << kind) | value << kind
        case.writes = [(start + 20, cases.PKT_ADDRESS, written, -1, "on_air")]
        back = start + restore if restore else None
        if vanish is not None:
            first = start + vanish + 16 * 10
            case.writes.append(("close", first, first + 32 + 8))
            back = first + 45
        case.writes.append((back, cases.PKT_ADDRESS, cases.PKT_RESET, -1))

    return adjust


def snapshot(chains, streams):
    # PKT written while a packet is on air must leave that packet alone. The
    # signal vanishes half way through data symbol 30 with LOSS_THRESHOLD or
    # LOSS_TIME written to 255, a clean packet gets LOSS_THRESHOLD 0 and
    # LOSS_TIME 1, and PREEMPT_MARGIN 0 meets a packet 3 dB stronger 1,500
    # samples in, whose summed power lies 4.8 dB above the locked level.
    data = phy.PREAMBLE_LEN + phy.n_ltf(1) * phy.SYM_LONG
    vanish = data + 30 * phy.SYM_LONG + phy.SYM_LONG // 2
    lost = ["mcs=0", "length=400", "snr=32", f"lost_at={vanish}"]
    entries = [dict(name="signal_loss", seed=2160 + i, causes=[5, 0], redraw=3,
                    adjust=live_pkt(lsb, 255, vanish=vanish), settings=lost)
               for i, lsb in enumerate((cases.PKT_LOSS_THRESHOLD_LSB, cases.PKT_LOSS_TIME_LSB))]
    clean = cases.PKT_RESET & ~0xFFFF00 | 1 << cases.PKT_LOSS_TIME_LSB
    entries.append(dict(single(2162, 0, 400, extra=["snr=32"]), redraw=3,
                        adjust=live_pkt(-1, clean, restore=tx.packet_samples(400, 0, 1) + 200)))
    first = tx.packet_samples(100, 0, 1)
    arrival = 1500
    entries.append(dict(name="preempt", seed=2165, causes="model",
                        adjust=combined(first_cause(cases.CAUSE_NONE),
                                        live_pkt(0, 0, restore=arrival + 800)),
                        settings=["rise=3", "snr=30", "first_length=100", "mcs=0", "length=150",
                                  f"at={(arrival - data + 0.5) / (first - data):.6f}"]))
    return entries


def first_cause(cause):
    def adjust(case, expected):
        if not expected or expected[0].result[0] != cause:
            raise ValueError(f"the model closes the first packet with "
                             f"{[e.result[0] for e in expected[:1]]}, the case needs {cause}")

    return adjust


def combined(*adjusts):
    def adjust(case, expected):
        for step in adjusts:
            step(case, expected)

    return adjust


def loud_then_quiet(seed, adjust):
    # The loud packet of unfollowed_tail with its header CRC failing, then three
    # quieter packets of 20 to 100 bytes, each 300 samples after the one before
    return dict(name="hdr_crc_fail", seed=seed, causes=[2, 0, 0, 0], adjust=adjust,
                settings=["first_level=-20", "first_mcs=0", "first_length=300", "level=-34",
                          "snr=30", "gap=300", "follow=3", "spread=1", "mcs=2"])


def restarted_in_body(flips, at, apart=1000):
    """adjust function that writes CTRL with flips toggled at sample at of the loud packet's
    body and writes it back apart samples later, so that the receiver searches again while
    the body is on air.

    With ENABLE among the flips the first write comes before the packet instead, so the
    receiver is enabled in the body and never sees the packet's start. The records after
    the last write come from the model run from that write on.
    """
    def adjust(case, expected):
        loud = case.sent[0]
        ctrl = cases.CTRL_ENABLE | case.chain_mask << cases.CTRL_CHAIN_MASK_LSB
        first = loud.start - 200 if flips & cases.CTRL_ENABLE else loud.start + at
        last = loud.start + at + (0 if flips & cases.CTRL_ENABLE else apart)
        if last >= loud.start + loud.info.n_samples - 1000:
            raise ValueError(f"the write at sample {last} is too near the loud packet's end")
        case.writes = [(first, cases.CTRL_ADDRESS, ctrl ^ flips, -1),
                       (last, cases.CTRL_ADDRESS, ctrl, -1)]
        later = cases.expected_from_sample(case, last, candidates=True)
        cases.check_decoded(case, later, [cases.CAUSE_NONE] * (len(case.sent) - 1))
        kept = [] if flips & cases.CTRL_ENABLE else expected[:1]
        expected[:] = kept + later

    return adjust


def on_air_enable(chains, streams):
    # The receiver is enabled 2,000 and 5,000 samples into the loud packet's body
    return [loud_then_quiet(2300 + i, restarted_in_body(cases.CTRL_ENABLE, at))
            for i, at in enumerate((2000, 5000))]


def on_air_mask(chains, streams):
    # Chain 1 is switched off and on again in the loud packet's body
    flip = 2 << cases.CTRL_CHAIN_MASK_LSB
    return [loud_then_quiet(seed, restarted_in_body(flip, at))
            for seed, at in ((2310, 2000), (2312, 5000))]


def on_air_narrow(chains, streams):
    # Narrow mode for 1,000 samples of the loud packet's body
    return [loud_then_quiet(2320 + i, restarted_in_body(cases.CTRL_NARROW, at))
            for i, at in enumerate((2000, 5000))]


# DET (THRESHOLD bits 7:0) and AGC (SEARCH_GAIN bits 14:8) with their reset values
DET_ADDRESS = 0x010
DET_RESET = 0x00002080
AGC_ADDRESS = 0x014
AGC_RESET = 0x00144014
NOISE_TAIL_GAP = 6000


def gain_after_timeout(threshold, search_gain, after):
    """adjust function for noise_tail: DET.THRESHOLD at threshold for the model and the
    design, and AGC.SEARCH_GAIN written after samples past the tone's end."""
    def adjust(case, expected):
        case.registers.append((DET_ADDRESS, DET_RESET & ~0xFF | threshold))
        case.acquisition = sync.SyncConfig(threshold=threshold / 256)
        again = cases.expected_from_receiver(case, candidates=True)
        cases.check_decoded(case, again, [cases.CAUSE_ACQ_TIMEOUT, cases.CAUSE_NONE])
        expected[:] = again
        tone_end = case.sent[0].start - NOISE_TAIL_GAP
        case.writes = [(tone_end + after, AGC_ADDRESS,
                        AGC_RESET & ~0x7F00 | search_gain << 8, -1)]

    return adjust


def noise_tail(chains, streams):
    # A 300-sample tone 1.5 dB under the noise trips the detector, whose threshold is
    # lowered to 0.3, and times out. Its end lowers the power by only 2.3 dB, so to the
    # tail rule it looks like a false trigger on noise. 1,500 samples after the tone the
    # search gain goes from 64 to 84, and the runs give the transceiver an offset that
    # moves by up to 1 LSB per gain step. The tone and the packet 6,000 samples after it
    # give one record each.
    return [dict(name="tone", seed=2401, causes="model",
                 adjust=gain_after_timeout(0x4C, 84, 1500),
                 settings=["tone_inr=-1.5", "tone_len=300", f"gap={NOISE_TAIL_GAP}",
                           "level=-34", "snr=30", "mcs=2", "length=60"])]


# Cycles of rst_n low for on_air_reset
RESET_CYCLES = 8


def reset_in_body(at, cycles=RESET_CYCLES):
    """adjust function that resets the receiver at samples into the loud packet's body.

    The testbench writes config.txt again once rst_n is high, so the CTRL
    write lands about two cycles after the release. The records after the
    loud packet's own come from the model run from that write on.
    """
    def adjust(case, expected):
        loud = case.sent[0]
        sample = loud.start + at
        if sample >= loud.start + loud.info.n_samples - 1000:
            raise ValueError(f"the reset at sample {sample} is too near the loud packet's end")
        case.writes = [("reset", sample, cycles)]
        enabled = sample + -(-(cycles + 3) // CYCLES_PER_SAMPLE)
        later = cases.expected_from_sample(case, enabled, candidates=True)
        cases.check_decoded(case, later, [cases.CAUSE_NONE] * (len(case.sent) - 1))
        expected[:] = expected[:1] + later

    return adjust


def on_air_reset(chains, streams):
    # rst_n low for 8 cycles 2,000 and 5,000 samples into the loud packet's body
    return [loud_then_quiet(2330 + i, reset_in_body(at)) for i, at in enumerate((2000, 5000))]


def slip_loss(chains, streams):
    # Packets at +-40 ppm whose signal vanishes 3 to 20 symbols into the data, in
    # normal and narrow mode, so that the loss flush meets a slip request of the
    # tracker on noise. The next packet carries the same clock offset.
    data = phy.PREAMBLE_LEN + phy.n_ltf(1) * phy.SYM_LONG
    entries = []
    for narrow in (0, 1):
        for symbols in range(3, 21):
            sco = 40 if symbols % 2 else -40
            entries.append(dict(name="signal_loss", seed=2200 + len(entries), causes=[5, 0],
                                redraw=3,
                                settings=["mcs=2", "length=300", "snr=34", f"sco={sco}",
                                          f"narrow={narrow}",
                                          f"lost_at={data + symbols * phy.SYM_LONG + 20}"]))
    return entries


# ACQ.FINE_FRACTION fields for fine_fraction: 1/4 of the peak takes the weak first
# path of the late_peak channel, and 15/16 takes only the strong path behind it
FRACTION_KEPT = 4
FRACTION_WRITTEN = 15
# Record differences that the scoreboard must see between the two fractions
SINR_APART = 4
SCO_APART = 34


def records_apart(first, second):
    """Whether every candidate record of first differs from second beyond the tolerances."""
    for candidate in [first] + first.alternates:
        sinr = max(abs(a - b) for a, b in zip(candidate.sinr, second.sinr))
        if (candidate.result == second.result and sinr <= SINR_APART
                and abs(candidate.sco - second.sco) <= SCO_APART):
            return False
    return True


def fraction_written(case, expected):
    """adjust function for fine_fraction: the packet's snapshot holds FRACTION_KEPT,
    and FRACTION_WRITTEN is written once the packet is on air, before the fine search.

    The model must decode with the snapshot's fraction and give a record that the
    scoreboard tells apart from the one with the written fraction.
    """
    from dataclasses import replace as copy_case

    def records(fraction):
        acquisition = sync.SyncConfig(first_fraction=fraction)
        return cases.expected_from_receiver(copy_case(case, acquisition=acquisition),
                                            candidates=True)

    kept, written = records(FRACTION_KEPT), records(FRACTION_WRITTEN)
    cases.check_decoded(case, kept)
    if not records_apart(kept[0], written[0]):
        raise ValueError("the written fraction leaves the record within the tolerances")
    expected[:] = kept
    acq = cases.ACQ_RESET & ~(0xF << cases.ACQ_FINE_FRACTION_LSB)
    sent = case.sent[0]
    case.registers.append((cases.ACQ_ADDRESS, acq | FRACTION_KEPT << cases.ACQ_FINE_FRACTION_LSB))
    case.writes = [(sent.start + phy.STF_LEN + 10, cases.ACQ_ADDRESS,
                    acq | FRACTION_WRITTEN << cases.ACQ_FINE_FRACTION_LSB, -1, "on_air"),
                   (sent.start + sent.info.n_samples + 100, cases.ACQ_ADDRESS, cases.ACQ_RESET, -1)]


def fine_fraction(chains, streams):
    # ACQ.FINE_FRACTION written between the detection and the fine search of a
    # packet over a channel whose strongest path lies 4 samples after a weaker
    # first path. The snapshot's fraction takes the first path, and the written
    # one would start T1 two samples after it, which costs several dB of SINR.
    return [dict(single(2400 + i, 7, 100, extra=["channel=late_peak", "snr=32"]), redraw=3,
                 adjust=fraction_written)
            for i in range(3)]


# Samples kept between the close of restart_disable and every tracker report
REPORT_MARGIN = 8


def enabled_at_once(case, expected):
    """adjust function for restart_disable: the model's record closed at the
    disabling write, and the enable right behind it.

    Sets must arrive again while the window queued just before the write is still
    being read, because a window queued at the restart would wait behind it. So
    the enable goes 2 samples after the write, while the last symbol is still on
    air. The close falls at most 4 samples after a data window's
    end. That window is flushed with the packet, which the scoreboard allows
    (one data symbol and its words fewer). The tracker reports keep
    REPORT_MARGIN samples, and the other events DISABLE_MARGIN.
    """
    disable, enable = case.writes[:2]
    case.writes[1] = (disable[0] + 2,) + tuple(enable[1:])
    close = disable[0] + 1
    record, events = cases.closed_first(case, close, cases.CAUSE_DISABLED)
    if not any(0 <= close - end <= 4 for end in events["windows"]):
        raise ValueError(f"the close at sample {close} does not follow a data window's end")
    times = [events[key] for key in ("detection", "falling_edge", "fine_join", "header",
                                     "tracked", "sinr")]
    near = [t for t in times if abs(close - t) < DISABLE_MARGIN]
    near += [t for t in events["reports"] if abs(close - t) < REPORT_MARGIN]
    if near:
        raise ValueError(f"the close at sample {close} lies too near the events at {near}")
    record.flush = "payload"
    expected[0] = record


def restart_disable(chains, streams):
    # The history of restart_history, then CTRL.ENABLE cleared as the second-last
    # data window of a packet is queued, while the window unit places the last
    # one in a sample count above 32,768, and set again at once. The next packet
    # follows 20 samples after the first one's end, which keeps the search from
    # settling on the first packet's tail.
    history = restart_history(chains, streams)[0]
    data = phy.PREAMBLE_LEN + phy.n_ltf(1) * phy.SYM_LONG
    write = data + (phy.n_sym(300, 3, 1) - 1) * phy.SYM_LONG - 3
    changed = dict(name="disable", seed=1441, redraw=3, adjust=enabled_at_once,
                   settings=["mcs=3", "length=300", "cfo=1e5", f"off={write}", "after=0"])
    return [history, changed]


# Draws of slip_flush per chain count: seed, data symbols before the vanish,
# samples into the next symbol and half-band phase
SLIP_FLUSH_ROWS = {4: ((2209, 6, 47, 1), (2209, 6, 48, 1)), 2: ((2208, 6, 48, 0),)}


def slip_flush(chains, streams):
    # Narrow-mode packets at -40 ppm as in slip_loss, whose signal vanishes where
    # the loss flush meets a slip request of the tracker on noise in the cycle it
    # is raised to the front end, or while it waits for the next set. The flush
    # lands within a set of that cycle only on these draws, and the phase is part
    # of the draw.
    data = phy.PREAMBLE_LEN + phy.n_ltf(1) * phy.SYM_LONG
    return [dict(name="signal_loss", seed=seed, causes=[5, 0],
                 settings=["mcs=2", "length=300", "snr=34", "sco=-40", "narrow=1",
                           f"phase={phase}", f"lost_at={data + symbols * phy.SYM_LONG + into}"])
            for seed, symbols, into, phase in SLIP_FLUSH_ROWS[chains]]


# Draws of flush_track_pop per chain count: seed and samples after the start
# of packet A's data symbol 6
FLUSH_TRACK_ROWS = {4: ((2501, 3), (2502, 0)), 2: ((2502, 0), (2502, 1))}


def flush_track_pop(chains, streams):
    # flush_track on draws where the preemption flushes packet A in the cycle
    # after one of its data slots is announced to the idle tracker, so that the
    # tracker would pop that slot in the cycle of the flush. A closes with cause 4
    # and B decodes.
    data = phy.PREAMBLE_LEN + phy.n_ltf(1) * phy.SYM_LONG
    payload = phy.n_sym(40, 0, 1) * phy.SYM_LONG
    symbol = 6
    return [dict(name="preempt", seed=seed, causes=[4, 0],
                 settings=["rise=10", "level=-55", "first_mcs=0", "first_length=40", "mcs=2",
                           "length=60", f"at={(symbol * phy.SYM_LONG + offset + 0.5) / payload:.6f}"])
            for seed, offset in FLUSH_TRACK_ROWS[chains]]


# Samples of noise before and after the packet of the dc_ cases, and the packet's
# level in dBFS. A detection on a DC residual comes about 80 sets after the
# packet's end.
DC_GAP = 2600
DC_LEVEL = -24
# Signal that nobody follows ahead of the packet in the burst and body cases:
# its length in sets and its level in dBFS, 30 dB over the noise
UNFOLLOWED_SETS = 1000
UNFOLLOWED_LEVEL = -34
# Sets from the start of the burst to the CTRL write of dc_narrow and dc_mask,
# and from there to the write that restores CTRL
BURST_WRITE = 400
FLIP_SETS = 200
CHAIN_1_OFF = 2 << cases.CTRL_CHAIN_MASK_LSB


def dc_packet(seed, adjust, level=DC_LEVEL, snr=40, length=80, gap=DC_GAP):
    return dict(name="single", seed=seed, adjust=adjust,
                settings=["mcs=2", f"length={length}", f"snr={snr}", f"level={level}",
                          "channel=flat", f"gap={gap}"])


def burst_packet(seed, adjust, gap=DC_GAP):
    return dc_packet(seed, adjust, level=UNFOLLOWED_LEVEL, snr=30, length=100, gap=gap)


def ctrl_of(mask, enable=cases.CTRL_ENABLE):
    return enable | mask << cases.CTRL_CHAIN_MASK_LSB


def with_ctrl(case, *values):
    """case.registers with its CTRL writes replaced by values, in order."""
    kept = [(address, data) for address, data in case.registers if address != cases.CTRL_ADDRESS]
    return kept + [(cases.CTRL_ADDRESS, value) for value in values]


def decoded_from(case, expected, first):
    """Set expected to the model's records from input sample first on, which must be
    the packet's alone, decoded."""
    later = cases.expected_from_sample(case, first, candidates=True)
    cases.check_decoded(case, later)
    expected[:] = later


# Samples between the enabling write, or the end of reset, and the packet in the
# enable, chain-enable and reset cases
DC_LEADS = (3, 3, 3, 3, 10, 20, 30, 40)


def cleared_start(case):
    """CTRL writes before the capture that leave no chain enabled, which clears the
    estimates and the search floor as a reset does."""
    return 0, ctrl_of(case.chain_mask, 0)


def chain_0_start(case):
    """CTRL write before the capture that enables chain 0 alone."""
    return (ctrl_of(1),)


# Ways of learning a signal ahead of the packet. Each changes the case and returns
# the input sample from which the model runs.
def learned_by_enable(lead, start_ctrl):
    """The CTRL writes of start_ctrl, then every chain enabled lead samples before the packet."""
    def learn(case):
        case.registers = with_ctrl(case, *start_ctrl(case))
        at = case.sent[0].start - lead
        case.writes = [(at, cases.CTRL_ADDRESS, ctrl_of(case.chain_mask), -1)]
        return at

    return learn


def learned_by_reset(lead, cycles=RESET_CYCLES):
    """rst_n low for cycles, so that the configuration written after it enables the
    receiver lead samples before the packet."""
    def learn(case):
        enabled = case.sent[0].start - lead
        case.writes = [("reset", enabled - -(-(cycles + 3) // CYCLES_PER_SAMPLE), cycles)]
        return enabled

    return learn


def learned_by_body(gap, seed):
    """Another packet's data without its preamble, ending gap samples before the packet."""
    def learn(case):
        chains = case.samples.shape[0]
        other = cases.build("single", seed, ["mcs=2", "length=300", f"level={UNFOLLOWED_LEVEL}",
                                             "snr=90", "channel=flat", "gap=0", f"n_rx={chains}"])
        data = other.sent[0].info.offsets["data"]
        first, end = unfollowed_end(case, gap)
        case.samples[:, first:end] += other.samples[:, data:data + UNFOLLOWED_SETS]
        return 0

    return learn


def learned_by_burst(gap, seed, flips=0, sets=UNFOLLOWED_SETS, level=UNFOLLOWED_LEVEL,
                     write=BURST_WRITE, apart=FLIP_SETS):
    """Wideband noise of sets samples at level dBFS, ending gap samples before the packet,
    with the CTRL bits of flips toggled write sets into it and written back apart sets later."""
    def learn(case):
        first, end = unfollowed_end(case, gap, sets)
        rng = np.random.default_rng(seed)
        power = channel.db_to_power(level)
        case.samples[:, first:end] += channel.awgn(rng, case.samples.shape[0], end - first, power)
        if not flips:
            return 0
        ctrl = ctrl_of(case.chain_mask)
        flipped = first + write
        case.writes = [(flipped, cases.CTRL_ADDRESS, ctrl ^ flips, -1),
                       (flipped + apart, cases.CTRL_ADDRESS, ctrl, -1)]
        return flipped + apart

    return learn


def decoded_after(learn):
    """adjust function of the dc_ cases whose packet decodes: the way of learning, then
    the model's records from the sample that it returns."""
    def adjust(case, expected):
        decoded_from(case, expected, learn(case))

    return adjust


def dc_enable(chains, streams):
    # The fast start of the estimates after the enable runs over the packet's short
    # training
    return [dc_packet(7001 + i, decoded_after(learned_by_enable(lead, cleared_start)))
            for i, lead in enumerate(DC_LEADS)]


def dc_chain_enable(chains, streams):
    # Chain 0 alone searches, and the chains above it make their fast start over the
    # packet's short training
    return [dc_packet(7101 + i, decoded_after(learned_by_enable(lead, chain_0_start)))
            for i, lead in enumerate(DC_LEADS)]


def dc_reset(chains, streams):
    # The fast start after a reset runs over the packet's short training
    return [dc_packet(7201 + i, decoded_after(learned_by_reset(lead)))
            for i, lead in enumerate(DC_LEADS)]


def unfollowed_end(case, gap, sets=UNFOLLOWED_SETS):
    """Start and end (last sample plus one) of the signal of sets samples ending gap samples
    before the packet."""
    end = case.sent[0].start - gap
    return end - sets, end


def dc_watch_clear(chains, streams):
    # A body whose preamble was missed ends 16 to 76 sets before a packet 10 dB
    # stronger. The level watch clears the estimates after the body, and their fast
    # start runs over the packet's short training.
    return [dc_packet(7601 + i, decoded_after(learned_by_body(gap, 8601 + i)))
            for i, gap in enumerate(range(16, 77))]


def dc_interferer(chains, streams):
    # A noise burst that qualifies no plateau, then a packet 0 to 48 sets after it
    return [burst_packet(7301 + i, decoded_after(learned_by_burst(gap, 8301 + i)))
            for i, gap in enumerate(range(0, 49, 4))]


def dc_narrow(chains, streams):
    # The bursts of dc_interferer with narrow mode for 200 of their sets, so that the
    # search restarts over a signal that the estimates have learned
    return [burst_packet(7401 + i,
                         decoded_after(learned_by_burst(gap, 8401 + i, cases.CTRL_NARROW)))
            for i, gap in enumerate(range(0, 49, 4))]


def dc_mask(chains, streams):
    # The bursts of dc_interferer with chain 1 off for 200 of their sets
    return [burst_packet(7501 + i, decoded_after(learned_by_burst(gap, 8501 + i, CHAIN_1_OFF)))
            for i, gap in enumerate(range(0, 49, 4))]


# DET.PLATEAU (bits 15:8) of dc_unfollowed, and the samples between the enabling
# write and the packet there
DET_PLATEAU_LSB = 8
SHORT_PLATEAU = 8
UNFOLLOWED_LEADS = (3, 11)
# Sets that the search stays blind after the end of a body in a packet tail
TAIL_BLIND = 48


def own_records_from(case, expected, first):
    """Set expected to the model's records from input sample first on, one per packet
    sent, each with the cause it was sent with.

    The model has no packet tail, so it also searches the end of a body that nobody
    follows, where the receiver stays blind for TAIL_BLIND sets, and a short
    DET.PLATEAU qualifies on that transient. After such a body the records are the
    model's up to the body's end, and the model started at the end of the blind time
    must find nothing.
    """
    from dataclasses import replace as copy_case
    last = case.sent[-1]
    if last.info is None or last.cause == cases.CAUSE_NONE:
        later = cases.expected_from_sample(case, first, candidates=True)
    else:
        end = last.start + last.info.n_samples
        cut = copy_case(case, samples=case.samples[:, :end])
        later = cases.expected_from_sample(cut, first, candidates=True)
        found = cases.expected_from_sample(case, end + TAIL_BLIND)
        if found:
            raise ValueError(f"the model finds {len(found)} records on the noise after "
                             f"the body that ends at sample {end}")
    cases.check_decoded(case, later, [sent.cause for sent in case.sent])
    expected[:] = later


def training_alone(noise, seed):
    """adjust function that keeps the packet's short training alone, with fresh noise
    (noise dBFS per chain) in place of everything after it. Its record is a timeout."""
    def adjust(case, expected):
        sent = case.sent[0]
        cut = sent.start + phy.STF_LEN
        chains, total = case.samples.shape
        rng = np.random.default_rng(seed)
        case.samples[:, cut:] = channel.awgn(rng, chains, total - cut, channel.db_to_power(noise))
        case.sent = [cases.Sent(start=sent.start, info=None, narrow=False,
                                rssi=[cases.RSSI_ABSENT] * 4, cfo=sent.cfo, sco=0,
                                cause=cases.CAUSE_ACQ_TIMEOUT, hdr_crc_ok=0, pay_crc_ok=0,
                                delivered=0)]

    return adjust


def unfollowed_packet(kind, seed, adjust, noise_seed, level=DC_LEVEL, snr=40):
    """A 100-byte MCS 0 packet that nobody follows to its end: its header CRC fails
    (crc), its header gives MCS 9 (mcs) or MCS 8 (mcs8), or its short training comes
    alone (stf)."""
    settings = ["mcs=0", "length=100", f"snr={snr}", f"level={level}", "channel=flat",
                f"gap={DC_GAP}"]
    if kind == "crc":
        return dict(name="hdr_crc_fail", seed=seed, adjust=adjust, causes=[cases.CAUSE_HDR_CRC],
                    settings=settings + ["follow=0"])
    if kind in ("mcs", "mcs8"):
        return dict(name="unsupported", seed=seed, adjust=adjust,
                    causes=[cases.CAUSE_UNSUPPORTED],
                    settings=settings + [f"kind={kind}", "follow=0"])
    return dict(name="single", seed=seed, settings=settings,
                adjust=combined(training_alone(level - snr, noise_seed), adjust))


def search_gain_draws(seed, chains, count):
    """The first count seeds from seed on whose unfollowed_packet the model locks at the
    search gain."""
    found = []
    for draw in range(seed, seed + 400):
        entry = unfollowed_packet("crc", draw, None, 0)
        case = cases.build(entry["name"], draw, entry["settings"] + [f"n_rx={chains}"])
        if cases.locked_gain(case.sent[0].rssi) == sync.SEARCH_GAIN:
            found.append(draw)
        if len(found) == count:
            return found
    raise ValueError(f"fewer than {count} draws from seed {seed} lock at the search gain")


def with_plateau(case, plateau):
    """Write DET.PLATEAU, and give the model the same plateau."""
    case.registers.append((DET_ADDRESS, DET_RESET & ~(0xFF << DET_PLATEAU_LSB)
                           | plateau << DET_PLATEAU_LSB))
    case.acquisition = sync.SyncConfig(plateau=plateau)


def unfollowed_enable(lead, plateau=None):
    """adjust function for dc_unfollowed: a cleared start as in dc_enable, DET.PLATEAU
    at plateau, and every chain enabled lead samples before the packet."""
    def adjust(case, expected):
        if plateau is not None:
            with_plateau(case, plateau)
        own_records_from(case, expected, learned_by_enable(lead, cleared_start)(case))

    return adjust


def dc_unfollowed(chains, streams):
    # The fast start after the enable runs over the short training of a packet that
    # is not followed to its end. With DET.PLATEAU at 8 a residual of that training
    # qualifies soonest on the noise after it.
    rows = itertools.product(("crc", "mcs", "stf"), UNFOLLOWED_LEADS)
    return [unfollowed_packet(kind, 7701 + i, unfollowed_enable(lead, SHORT_PLATEAU), 8701 + i)
            for i, (kind, lead) in enumerate(rows)]


# Lone short trainings of dc_unfollowed_plateau per chain count: seed and lead
PLATEAU_TRAINING_ROWS = {2: ((7812, 3), (7848, 9), (7816, 11), (7851, 15), (7811, 23)),
                         4: ((7834, 3), (7881, 9), (7885, 17), (7896, 17), (7811, 23))}


def dc_unfollowed_plateau(chains, streams):
    # dc_unfollowed with the reset DET.PLATEAU, where a residual qualifies on fewer
    # draws. The short trainings before the one at 23 samples are draws where one did,
    # and the header packets lock at the search gain, so that no gain change at their
    # end relearns the estimates.
    entries = [unfollowed_packet("stf", seed, unfollowed_enable(lead), seed + 1000)
               for seed, lead in PLATEAU_TRAINING_ROWS[chains]]
    crc, mcs = search_gain_draws(7851, chains, 2)
    entries.append(unfollowed_packet("crc", crc, unfollowed_enable(3), 0))
    entries.append(unfollowed_packet("mcs", mcs, unfollowed_enable(11), 0))
    return entries


def burst_then_unfollowed(gap, seed):
    """adjust function for dc_interferer_unfollowed: the burst of dc_interferer, ending
    gap samples before the packet."""
    def adjust(case, expected):
        own_records_from(case, expected, learned_by_burst(gap, seed)(case))

    return adjust


def dc_interferer_unfollowed(chains, streams):
    # The bursts of dc_interferer ahead of packets that are not followed to their end,
    # at the level of dc_unfollowed. The header packets lock at the search gain as in
    # dc_unfollowed_plateau. The last two short trainings are draws where a residual
    # qualified with two chains.
    rows = [("crc", gap) for gap in (0, 16, 32, 48)] + [("mcs", gap) for gap in (8, 24, 40)]
    seeds = search_gain_draws(7901, chains, len(rows))
    entries = [unfollowed_packet(kind, seed, burst_then_unfollowed(gap, seed + 1000), 0)
               for (kind, gap), seed in zip(rows, seeds)]
    trainings = [(7951 + i, gap) for i, gap in enumerate(range(0, 49, 8))]
    trainings += [(7960, 16), (7967, 16)]
    entries += [unfollowed_packet("stf", seed, burst_then_unfollowed(gap, seed + 1000), seed + 2000)
                for seed, gap in trainings]
    return entries


# Leads of the enabling write or the end of reset, and gaps after a body or a
# burst, of the dc_after_ cases
AFTER_LEADS = (3, 20)
AFTER_BODY_GAPS = (24, 48)
AFTER_BURST_GAPS = (0, 24)
# Samples from the disabling write to the enable while the packet's body is
# still on air, and from the packet's end to the enable of a late draw
REENABLE_SAMPLES = 100
REENABLE_LATE = 20

# Ends of the dc_after_ packets: case, settings and the causes the model must give.
# The timeout is a short training alone, the disabled packet is a single one closed
# by writes, and the preempting packet outlasts the one it preempts.
ENDINGS = {
    "crc": ("hdr_crc_fail", ["follow=0"], [cases.CAUSE_HDR_CRC]),
    "unsupported": ("unsupported", ["kind=mcs", "follow=0"], [cases.CAUSE_UNSUPPORTED]),
    "timeout": ("signal_loss", [f"lost_at={phy.STF_LEN}", "follow=0"], [cases.CAUSE_ACQ_TIMEOUT]),
    "loss": ("signal_loss", ["follow=0"], [cases.CAUSE_SIGNAL_LOST]),
    "disable": ("single", [], None),
    "preempt": ("preempt", ["rise=10", "first_length=80", "length=300"],
                [cases.CAUSE_PREEMPTED, cases.CAUSE_NONE]),
}


def ended(learn, causes):
    """adjust function for the dc_after_ cases: the records of the model run from the
    sample that learn returns, which must be causes alone."""
    def adjust(case, expected):
        later = cases.expected_from_sample(case, learn(case), candidates=True)
        cases.check_decoded(case, later, causes)
        expected[:] = later

    return adjust


def disabled_after(learn, late, symbols=4):
    """adjust function for the dc_after_ cases: CTRL.ENABLE cleared 47 samples into the
    packet's data symbol symbols and set again REENABLE_SAMPLES later, or REENABLE_LATE
    samples after the packet's end when late.

    The record is the model's closed at the write, with the model run from the sample
    that learn returns, and the model must give nothing from the enable on.
    """
    def adjust(case, expected):
        from dataclasses import replace as copy_case
        first = learn(case)
        packet = case.sent[0]
        write = packet.start + packet.info.offsets["data"] + symbols * phy.SYM_LONG + 47
        enable = write + REENABLE_SAMPLES
        if late:
            enable = packet.start + packet.info.n_samples + REENABLE_LATE

        # The model sees the capture from the first sample on
        later = copy_case(case, samples=case.samples[:, first:], writes=[],
                          sent=[copy_case(s, start=s.start - first) for s in case.sent])
        close = write + 1 - first
        record, events = cases.closed_first(later, close, cases.CAUSE_DISABLED)
        if events.get("sinr") is None or events["sinr"] >= close:
            raise ValueError(f"the close at sample {write + 1} comes before the stream SINR")
        near = [t + first for t in events["windows"] + events["reports"]
                if abs(close - t) < DISABLE_MARGIN]
        if near:
            raise ValueError(f"the close at sample {write + 1} lies within {DISABLE_MARGIN} "
                             f"samples of the events at {near}")
        again = cases.expected_from_sample(case, enable, candidates=True)
        if again:
            raise ValueError(f"the model gives {[e.result for e in again]} after the enable")

        record.flush = "payload"
        cases.shift_expected(record, first)
        expected[:] = [record]
        ctrl = ctrl_of(case.chain_mask)
        case.writes += [(write, cases.CTRL_ADDRESS, ctrl & ~cases.CTRL_ENABLE, -1),
                        (enable, cases.CTRL_ADDRESS, ctrl, -1)]

    return adjust


def after_packet(seed, ending, learn, quiet=False, late=False):
    """Entry of a dc_after_ case: the dc_packet packet, or the burst_packet one when
    quiet, with the end that ending names."""
    name, settings, causes = ENDINGS[ending]
    level, snr, length = (UNFOLLOWED_LEVEL, 30, 100) if quiet else (DC_LEVEL, 40, 80)
    adjust = disabled_after(learn, late) if causes is None else ended(learn, causes)
    return dict(name=name, seed=seed, causes="model", adjust=adjust,
                settings=["mcs=2", f"length={length}", f"snr={snr}", f"level={level}",
                          "channel=flat", f"gap={DC_GAP}"] + settings)


def after_matrix(seed, endings, learn_of, values, quiet=False):
    """Entries of every end in endings with each of two values of the way of learning.
    learn_of takes the value and a seed. A disabled packet is enabled again in its body
    with the first value and after its end with the second."""
    entries = []
    for i, ending in enumerate(endings):
        for j, value in enumerate(values):
            draw = seed + 10 * i + j
            entries.append(after_packet(draw, ending, learn_of(value, draw + 1000), quiet,
                                        late=j == 1))
    return entries


def dc_after_enable(chains, streams):
    # The fast start of dc_enable over the short training of a packet whose signal
    # is lost, that is disabled or that is preempted. Nothing may follow its record.
    return after_matrix(9001, ("loss", "disable", "preempt"),
                        lambda lead, _: learned_by_enable(lead, cleared_start), AFTER_LEADS)


def dc_after_chain_enable(chains, streams):
    # The fast start of the chains above chain 0 over the short training of a packet
    # with every end of ENDINGS
    return after_matrix(9101, ENDINGS, lambda lead, _: learned_by_enable(lead, chain_0_start),
                        AFTER_LEADS)


def dc_after_reset(chains, streams):
    return after_matrix(9201, ENDINGS, lambda lead, _: learned_by_reset(lead), AFTER_LEADS)


def dc_after_watch_clear(chains, streams):
    # The seeds pass over a large-build draw where the model takes a plateau at the
    # body's end, just ahead of the packet
    return after_matrix(9307, ENDINGS, learned_by_body, AFTER_BODY_GAPS)


def dc_after_interferer(chains, streams):
    return after_matrix(9401, ("loss", "disable", "preempt"), learned_by_burst,
                        AFTER_BURST_GAPS, quiet=True)


def dc_after_narrow(chains, streams):
    # The seeds pass over a small-build draw whose preempting packet fades to the first
    # one's level on both chains
    def learn(gap, seed):
        return learned_by_burst(gap, seed, cases.CTRL_NARROW)

    return after_matrix(9503, ENDINGS, learn, AFTER_BURST_GAPS, quiet=True)


def dc_after_mask(chains, streams):
    # The seeds pass over a small-build draw where the model, run from the enable in
    # the disabled packet's body, detects the body's end. The tail rule keeps the
    # design from that detection, which the model does not have.
    def learn(gap, seed):
        return learned_by_burst(gap, seed, CHAIN_1_OFF)

    return after_matrix(9603, ENDINGS, learn, AFTER_BURST_GAPS, quiet=True)


def mask_restarted(case, expected):
    """adjust function for tail_meet: the close at the mask write, then the records of
    the model run from that write on with the written chains, and from the write that
    restores the mask on with every chain.

    The model's receiver starts at the write itself, without the 16 sets that the
    detector ignores after its restart, and takes the packet up again from what is
    left of its short training. Its record of the packet gets the fields and air
    time of the close.
    """
    from dataclasses import replace as copy_case
    dropped, restored = case.writes[:2]
    record, _ = cases.closed_first(case, dropped[0] + 1, cases.CAUSE_DISABLED)
    record.flush = "acquisition"
    written = dropped[2] >> cases.CTRL_CHAIN_MASK_LSB & 0xF
    kept = cases.expected_from_sample(copy_case(case, chain_mask=written), dropped[0],
                                      candidates=True)
    kept = [e for e in kept if e.start < restored[0]]
    for e in kept:
        for candidate in [e] + e.alternates:
            if candidate.air is None and abs(candidate.start - record.start) <= phy.STF_LEN:
                candidate.start, candidate.fields, candidate.air = (record.start, record.fields,
                                                                    record.air)
    later = cases.expected_from_sample(case, restored[0], candidates=True)
    expected[:] = [record] + kept + later


# Draws of tail_meet per chain count: seed, samples into the packet of the mask
# write and payload bytes
TAIL_MEET_ROWS = {4: ((2030, 120, 56), (2303, 121, 32), (2606, 122, 20)),
                  2: ((2113, 119, 44), (2169, 122, 32), (2251, 120, 56), (2693, 121, 44))}


def tail_meet(chains, streams):
    # Every chain on, then all but the last one dropped 119 to 122 samples into
    # a short packet. The packet closes with cause 7, is detected again on the
    # last chain after its short training and times out while its body goes on.
    # On these draws the transient of the body's end would qualify a plateau at
    # the tail's 32nd quiet set, where a restart at the tail's end would meet it.
    # The mask goes back 300 samples after the body, and a packet follows 200
    # samples later.
    mask = (1 << chains) - 1
    return [dict(name="disable", seed=seed, causes="model", adjust=mask_restarted,
                 settings=[f"mask={mask:#x}", "mcs=3", f"length={length}", "snr=32",
                           "channel=flat", f"flip={mask >> 1 << cases.CTRL_CHAIN_MASK_LSB:#x}",
                           f"off={offset}", "rest=300", "after=200"])
            for seed, offset, length in TAIL_MEET_ROWS[chains]]


# Packets of dc_relearn, followed to their end (good) or not, the samples from the
# enabling write to the packet, and the leads at which every chain searches
RELEARN_KINDS = ("good", "crc", "mcs8", "mcs", "stf")
RELEARN_LEADS = tuple(range(3, 12))
RELEARN_ALL_CHAINS = (3, 7, 11)


def relearn_packet(kind, seed, lead, plateau, mask=0):
    """The dc_enable packet (good) or an unfollowed_packet of kind, with DET.PLATEAU at
    plateau (the reset value when None), enabled lead samples before it after a cleared
    start, and CTRL.CHAIN_MASK at mask (every chain when 0)."""
    adjust = unfollowed_enable(lead, plateau)
    if kind == "good":
        entry = dc_packet(seed, adjust)
    else:
        entry = unfollowed_packet(kind, seed, adjust, seed + 1000)
    if mask:
        entry["settings"].append(f"mask={mask:#x}")
    return entry


def model_draw(make, seed, chains, streams, margin=(), tries=4):
    """make(seed) for the first seed of seed, seed + 500, ... whose causes and adjust
    function the model meets, also with the settings of margin added, so that a draw
    that the model cannot decode or decodes only just, or where it qualifies a plateau
    on a body or on the noise after the packet, is left out."""
    for draw in range(tries):
        entry = make(seed + 500 * draw)
        settings = entry["settings"] + [f"n_rx={chains}", f"streams={streams}"]
        variants = [settings] + ([settings + list(margin)] if margin else [])
        try:
            for variant in variants:
                case = cases.build(entry["name"], entry["seed"], variant)
                expected = cases.expected_from_receiver(case, candidates=True)
                cases.check_decoded(case, expected, entry.get("causes"))
                entry["adjust"](case, expected)
        except ValueError:
            continue
        return entry
    raise ValueError(f"no draw from seed {seed} on gives the case's records in the model")


def dc_relearn(chains, streams, plateau=SHORT_PLATEAU, seed=20001, alone=RELEARN_KINDS):
    # The fast start after the enable runs over the short training, the detection
    # rewinds the estimates, and the end of its hold relearns them. The noise after
    # the packet must give nothing, whichever way the packet ends. Chain 0 searches
    # alone at every lead for the kinds of alone, where a residual qualifies soonest,
    # and every chain searches at three of the leads. Each row keeps its seed in the
    # full matrix of kinds, leads and masks.
    rows = itertools.product(RELEARN_KINDS, RELEARN_LEADS, (0, 0x1))
    return [model_draw(lambda draw: relearn_packet(kind, draw, lead, plateau, mask), seed + i,
                       chains, streams)
            for i, (kind, lead, mask) in enumerate(rows)
            if kind in alone and mask or not mask and lead in RELEARN_ALL_CHAINS]


def dc_relearn_plateau(chains, streams):
    # A short training alone on chain 0 is left out. With the reset DET.PLATEAU it is
    # detected only after the fast start and the refill, some 135 samples in, so its
    # coarse CFO takes noise after the training, which the model, without a fast start,
    # does not see.
    return dc_relearn(chains, streams, plateau=None, seed=20091, alone=RELEARN_KINDS[:-1])


# Loud burst of dc_burst_restart, 35 dB over the noise of burst_packet: its sets and
# level in dBFS, the sets from its start to the CTRL write, and the sets from its
# end to the write that restores CTRL and to the packet. The noise ahead of the
# burst lets the estimates settle.
LOUD_SETS = 1500
LOUD_LEVEL = -29
LOUD_WRITES = (24, 48, 96, 192)
LOUD_RESTORE = 1500
LOUD_PACKET = 4000
LOUD_SETTLE = 1500


def dc_burst_restart(chains, streams):
    # A CTRL write that starts the search again while the estimates follow a loud burst
    # that nobody follows, with the last chain switched off or narrow mode set. Only the
    # packet after the write that restores CTRL may give a record.
    last_chain = (1 << (chains - 1)) << cases.CTRL_CHAIN_MASK_LSB
    rows = itertools.product((last_chain, cases.CTRL_NARROW), LOUD_WRITES)
    return [burst_packet(12201 + i,
                         decoded_after(learned_by_burst(LOUD_PACKET, 13201 + i, flips, LOUD_SETS,
                                                        LOUD_LEVEL, write,
                                                        LOUD_SETS - write + LOUD_RESTORE)),
                         gap=LOUD_SETTLE + LOUD_SETS + LOUD_PACKET)
            for i, (flips, write) in enumerate(rows)]


# dc_reenable: samples from the start of the disabled packet to the disabling write
# and from its end to the enable, sets from the enable to the packet, the packet's
# SNR in dB over the noise of the dc_ cases (dBFS), and the noise ahead of the packet
DISABLED_AT = 400
REENABLE_AFTER = 300
REENABLE_LEADS = (-40, -20, 0, 10, 20, 40)
REENABLE_SNRS = (12, 30)
DC_NOISE = DC_LEVEL - 40
REENABLE_GAP = 5200
# Samples by which the design may detect the packet after the model, and leave the
# air after the packet's last sample
DETECT_LATE = 32
AIR_LATE = 16


def on_air_from(case, first):
    """The model's records from input sample first on, as expected_from_sample gives them
    but with the packets already on air at first kept, and the sample of each detection."""
    from dataclasses import replace as copy_case
    from dvr_model import rx
    sent = [copy_case(s, start=s.start - first) for s in case.sent
            if s.info is not None and s.start + s.info.n_samples > first]
    later = copy_case(case, samples=case.samples[:, first:], sent=sent, writes=[])
    config = rx.RxConfig(n_chains=case.n_chains, n_streams=case.n_streams,
                         chain_mask=case.chain_mask, narrow=case.narrow,
                         acquisition=case.acquisition or sync.SyncConfig())
    detections = [first + result.detected for result in rx.receive(later.samples, config)]
    expected = cases.expected_from_receiver(later, candidates=True)
    for e in expected:
        cases.shift_expected(e, first)
    return expected, detections


def reenabled(after, busy, seed):
    """adjust function for dc_reenable: the enable goes after samples ahead of the case's
    packet, REENABLE_AFTER samples after the end of a 100-byte MCS 0 packet at -34 dBFS
    whose CTRL.ENABLE is cleared DISABLED_AT samples after its start. Without busy the
    writes come at the same samples on noise alone.

    The closed packet's record is the model's, closed at the write. The case's packet
    must decode in the model run from the enable on, and STATUS.ON_AIR must read 1
    DETECT_LATE samples after the model's detection.
    """
    def adjust(case, expected):
        from dataclasses import replace as copy_case
        packet = case.sent[0]
        enable = packet.start - after
        other = cases.build("single", seed, ["mcs=0", "length=100", f"level={UNFOLLOWED_LEVEL}",
                                             "snr=90", "channel=flat", "gap=0",
                                             f"n_rx={case.samples.shape[0]}"])
        length = other.samples.shape[1]
        first = enable - REENABLE_AFTER - length
        disable = first + DISABLED_AT
        if first < 0:
            raise ValueError(f"the disabled packet would start at sample {first}")
        ctrl = ctrl_of(case.chain_mask)
        case.writes = [(disable, cases.CTRL_ADDRESS, ctrl & ~cases.CTRL_ENABLE, -1),
                       (enable, cases.CTRL_ADDRESS, ctrl, -1)]
        closed = []
        if busy:
            case.samples[:, first:first + length] += other.samples
            case.sent.insert(0, copy_case(other.sent[0], start=first, cause=cases.CAUSE_DISABLED,
                                          pay_crc_ok=0))
            record, _ = cases.closed_first(case, disable + 1, cases.CAUSE_DISABLED)
            record.flush = "acquisition"
            closed = [record]

        later, detections = on_air_from(case, enable)
        cases.check_decoded(case, later, [cases.CAUSE_NONE])
        last = packet.start + packet.info.n_samples - 1
        case.writes.append(("close", detections[0] + DETECT_LATE, last + AIR_LATE))
        expected[:] = closed + later

    return adjust


def dc_reenable(chains, streams):
    # A packet closed by a disable ahead of the enable, or the same writes on quiet air.
    # The packet after the enable must be detected as soon as after any enable that
    # keeps the estimates. The model must decode each draw with the packet 2 dB weaker
    # as well, because a short training cut by the enable leaves little margin at 12 dB.
    rows = itertools.product((True, False), REENABLE_SNRS, REENABLE_LEADS)
    return [model_draw(lambda draw: dc_packet(draw, reenabled(lead, busy, draw + 1000),
                                              level=DC_NOISE + snr, snr=snr, gap=REENABLE_GAP),
                       12301 + i, chains, streams,
                       margin=[f"level={DC_NOISE + snr - 2}", f"snr={snr - 2}"])
            for i, (busy, snr, lead) in enumerate(rows)]


# Sample of the packet on which the mask write of flush_chest_mask is timed. The write
# lands a sample later, 546 samples into the packet, so that the flush comes in the
# cycle after the chest offers a legacy channel-matrix beat that the prep has not taken.
CHEST_FLUSH_AT = 545


def mask_closed(case, expected):
    """adjust function for flush_chest_mask: the model's record of the first packet closed
    at the mask write, and the second packet as the model decodes it."""
    close = case.writes[0][0] + 1
    record, _ = cases.closed_first(case, close, cases.CAUSE_DISABLED)
    record.flush = "acquisition"
    expected[0] = record


def flush_chest_mask(chains, streams):
    # Every chain on, then chains 1 and 2 dropped from CTRL.CHAIN_MASK in a 42-byte MCS 0
    # packet's stream training. The mask goes back 300 samples after the packet, and a
    # packet follows 200 samples later.
    mask = (1 << chains) - 1
    dropped = (mask & ~0x9) << cases.CTRL_CHAIN_MASK_LSB
    return [dict(name="disable", seed=12401, adjust=mask_closed,
                 settings=["mcs=0", "length=42", "snr=30", "channel=flat", f"flip={dropped:#x}",
                           f"off={CHEST_FLUSH_AT}", "rest=300", "after=200"])]


SCENARIOS = {
    "smoke": smoke,
    "mcs": mcs,
    "mcs_full": mcs_full,
    "header_errors": header_errors,
    "back_to_back": back_to_back,
    "stall_8k": stall_8k,
    "stall_2ms": stall_2ms,
    "order": order,
    "short_guard": short_guard,
    "latency": latency,
    "latency_full": latency_full,
    "narrow_mcs7_long": narrow_mcs7_long,
    "narrow_mcs7_long_second": narrow_mcs7_long_second,
    "high_snr": high_snr,
    "reset": reset,
    "stall_full": stall_full,
    "preempt": preempt,
    "tone": tone,
    "beamformed": beamformed,
    "cover_cancel": cover_cancel,
    "max_packet": max_packet,
    "late_detect": late_detect,
    "stray": stray,
    "false_trigger_drain": false_trigger_drain,
    "saturation": saturation,
    "singular": singular,
    "interferer_dc": interferer_dc,
    "saturation_narrow": saturation_narrow,
    "preempt_loss": preempt_loss,
    "signal_loss": signal_loss,
    "early_loss": early_loss,
    "slip": slip,
    "header_rules": header_rules,
    "mcs_streams": mcs_streams,
    "preempt_phases": preempt_phases,
    "sco_study": sco_study,
    "sco_part": sco_part,
    "sco_draw": sco_draw,
    "one_chain": one_chain,
    "chain_mask": chain_mask,
    "preempt_estimate": preempt_estimate,
    "disable": disable,
    "flush_chest": flush_chest,
    "flush_track": flush_track,
    "acq_window": acq_window,
    "snapshot": snapshot,
    "slip_loss": slip_loss,
    "two_path": two_path,
    "unfollowed_tail": unfollowed_tail,
    "late_chain_mask": late_chain_mask,
    "restart_history": restart_history,
    "restart_narrow": restart_narrow,
    "restart_mask": restart_mask,
    "on_air_enable": on_air_enable,
    "on_air_mask": on_air_mask,
    "on_air_narrow": on_air_narrow,
    "noise_tail": noise_tail,
    "on_air_reset": on_air_reset,
    "fine_fraction": fine_fraction,
    "restart_disable": restart_disable,
    "slip_flush": slip_flush,
    "flush_track_pop": flush_track_pop,
    "dc_enable": dc_enable,
    "dc_chain_enable": dc_chain_enable,
    "dc_reset": dc_reset,
    "dc_watch_clear": dc_watch_clear,
    "dc_interferer": dc_interferer,
    "dc_narrow": dc_narrow,
    "dc_mask": dc_mask,
    "dc_unfollowed": dc_unfollowed,
    "dc_unfollowed_plateau": dc_unfollowed_plateau,
    "dc_interferer_unfollowed": dc_interferer_unfollowed,
    "dc_after_enable": dc_after_enable,
    "dc_after_chain_enable": dc_after_chain_enable,
    "dc_after_reset": dc_after_reset,
    "dc_after_watch_clear": dc_after_watch_clear,
    "dc_after_interferer": dc_after_interferer,
    "dc_after_narrow": dc_after_narrow,
    "dc_after_mask": dc_after_mask,
    "tail_meet": tail_meet,
    "dc_relearn": dc_relearn,
    "dc_relearn_plateau": dc_relearn_plateau,
    "dc_burst_restart": dc_burst_restart,
    "dc_reenable": dc_reenable,
    "flush_chest_mask": flush_chest_mask,
}


# Scenarios outside CI that play every narrow-mode entry on both half-band phases.
# The others alternate the phase over their narrow-mode entries.
BOTH_PHASES = {"mcs_full", "latency_full"}


def narrow_phases(entries, both, only=None):
    """The entries with the half-band phase of each narrow-mode one set.

    Narrow-mode entries alternate between the two phases, take both with both,
    or take phase only where it is given.
    """
    out = []
    count = 0
    for entry in entries:
        settings = entry.get("settings", [])
        if "narrow=1" not in settings or any(item.startswith("phase=") for item in settings):
            out.append(entry)
            continue
        phases = (0, 1) if both else (count % 2,) if only is None else (only,)
        count += 1
        for phase in phases:
            out.append(dict(entry, settings=settings + [f"phase={phase}"]))
    return out


def main():
    out = Path(sys.argv[1])
    opts = cases.bench_options(sys.argv[2:])
    chains, streams = int(opts["chains"]), int(opts["streams"])
    name = opts.get("scenario")
    if name not in SCENARIOS:
        raise SystemExit(f"unknown scenario {name}; scenarios: {', '.join(SCENARIOS)}")
    options = {key: int(opts[key], 0) for key in ("mask", "nss", "draw") if key in opts}
    if "arrival" in opts:
        options["arrival"] = int(opts["arrival"])
    only = int(opts["phase"]) if "phase" in opts else None
    entries = narrow_phases(SCENARIOS[name](chains, streams, **options), name in BOTH_PHASES, only)
    cases.write_sequence(out, entries, chains, streams)
    if name == "reset":
        traffic = [dict(name="burst", seed=902, settings=["count=3", "gap=200", "length=600",
                                                          "mcs=3"])]
        cases.write_sequence(out / "traffic", traffic, chains, streams)


if __name__ == "__main__":
    main()
