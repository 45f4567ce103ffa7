#!/usr/bin/env python3
"""Stimulus and expected values for the acquisition bench, from the reference model."""

import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "model"))
from dvr_model import cases, channel, phy, rx, sync  # noqa: E402
from dvr_model.tx import TxParams, transmit  # noqa: E402

TIMEOUT = sync.SyncConfig().window

# CFO tolerances in Hz with four chains, growing with the square root of
# 4 / chains. The coarse estimate is held to the applied offset. At 30 dB the
# fine estimate is held to the model's own estimate on the same capture, and at
# 10 dB, where the noise of the two windows differs, to the applied offset at
# about four times the model's spread.
COARSE_TOLERANCE = {10: 12e3, 30: 4e3}
FINE_TOLERANCE = {10: 4e3, 30: 0.5e3}

# At 20 and 3 dB (the late and stray cases) the coarse estimate only has to leave
# a residual that the fine stage measures well, a third of its +-156 kHz range.
# The fine tolerance is the 10 dB one at 20 dB, widened by the noise amplitude,
# sqrt(5), at 3 dB.
LOW_SNR_TOLERANCE = {20: (52e3, 4e3), 3: (52e3, 4e3 * np.sqrt(5))}

# Late detection: the first samples of each short training are cut, so that the
# plateau qualifies (32 sets) at the given sample of the full short training
QUALIFY_OFFSET = 65
LATE_CFO = 60e3

# A detection up to this many samples into the short training must decode. On one
# chain at 3 dB the matched filter's peak can stay below its noise bound at any
# detection time, so there a timeout is accepted for every packet.
LATEST_DECODE = 148
NEVER = 1 << 20

# name: settings of the model's burst case, seed
CASES = {
    "mp10": (["snr=10", "count=4", "cfo=120000", "length=60"], 61),
    "mp30": (["snr=30", "count=4", "cfo=-180000", "length=60"], 62),
    "mp10_zero": (["snr=10", "count=4", "cfo=0", "length=60"], 63),
    "narrow30": (["snr=30", "count=3", "cfo=90000", "length=60", "narrow=1"], 64),
    "narrow10": (["snr=10", "count=3", "cfo=-70000", "length=60", "narrow=1"], 65),
    "tx2_10": (["snr=10", "count=6", "cfo=-40000", "length=60", "nss=2"], 66),
    "tx2_30": (["snr=30", "count=6", "cfo=150000", "length=60", "nss=2"], 67),
    "tx4_10": (["snr=10", "count=6", "cfo=80000", "length=60", "nss=4"], 68),
    "tx4_30": (["snr=30", "count=6", "cfo=-120000", "length=60", "nss=4"], 69),
    "bf4_10": (["snr=10", "count=6", "cfo=30000", "length=60", "bf=1"], 70),
}


# Two strong paths 2 samples apart (the model's two-path channel). Behind the first path
# the 1-bit filter's sidelobes pair up to half of the largest pair 6 positions later in
# about one search in ten.
TWO_PATH_TAPS = cases.TWO_PATH_TAPS
TWO_PATH_SNR = 38.6
# Draws whose window the old last-path rule put 2 sets after the first path with four
# and with two chains, among two that it placed well
TWO_PATH_DRAWS = (38, 40, 57, 39, 93, 123)


def two_path_case(chains):
    """One-stream MCS 5 to 7 packets over the two-path channel, each with its own offsets."""
    parts = []
    packets = []
    position = 0
    for draw in TWO_PATH_DRAWS:
        rng = np.random.default_rng(1000 + draw)
        mcs = int(rng.integers(5, 8))
        length = int(rng.integers(100, 401))
        cfo_hz = rng.uniform(-150e3, 150e3)
        sco_ppm = rng.uniform(-20.0, 20.0)
        wave, _ = transmit(TxParams(length=length, mcs=mcs), rng=rng)
        link = channel.Channel(TWO_PATH_TAPS[:chains, None, :])
        capture, _, start = channel.simulate(wave, rng, n_rx=chains, snr_db=TWO_PATH_SNR,
                                             channel=link, cfo_hz=cfo_hz, sco_ppm=sco_ppm)
        parts.append(capture)
        packets.append((position + start, wave.shape[1], True, cfo_hz))
        position += capture.shape[1]
    return np.concatenate(parts, axis=1), packets


def window_case(chains, seed):
    """A short training alone, then 2 us later a whole packet, twice.

    With ACQ.WINDOW 0 or 1 every detection must time out, and the next short training
    must still be detected.
    """
    rng = np.random.default_rng(seed)
    link = channel.multipath(rng, chains, 1)
    parts = []
    packets = []
    position = 0
    for _ in range(2):
        wave, _ = transmit(TxParams(length=60, mcs=2), rng=rng)
        for cut, lead, tail in ((phy.STF_LEN, 400, 0), (wave.shape[1], WINDOW_GAP, 400)):
            capture, _, start = channel.simulate(wave[:, :cut], rng, n_rx=chains, snr_db=30.0,
                                                 channel=link, cfo_hz=WINDOW_CFO, lead=lead,
                                                 tail=tail)
            parts.append(capture)
            # No packet may give a boundary, whole or not
            packets.append((position + start, cut, False))
            position += capture.shape[1]
    return np.concatenate(parts, axis=1), packets


WINDOW_GAP = 40
WINDOW_CFO = 50e3


def fine_rule(samples, stf_end):
    """Boundary from the model's 1-bit matched-filter rule, or None when T2 is judged absent."""
    timing = sync.fine_timing(samples, stf_end, sync.SyncConfig())
    return None if timing is None else timing[0]


# At 3 dB the design's coarse estimate lies up to 52 kHz from the model's, which
# moves the rms of the 8 filter outputs around T2 by several percent (stray seed 10
# with two chains: 348 without offset and 365 at -25 kHz, against a bound of 364),
# so a packet this close to the bound may go either way
BOUND_MARGIN = 0.1


def bound_level(capture, start):
    """The model's 8-position rms around T2 over its bound, for the packet at start."""
    cfg = sync.SyncConfig()
    metric, products = sync.delay_correlation(capture, cfg.corr_length)
    power = sync.moving_power(capture, cfg.corr_length)
    found = sync.plateaus(metric, power, cfg)
    detection = sync.next_detection(found, start, cfg)
    stf_end = None if detection is None else sync.falling_edge(metric, detection, cfg)
    if stf_end is None:
        return None
    coarse = sync.coarse_cfo(products, stf_end, detection)
    segment = sync.rotate(capture[:, stf_end - 64:stf_end + 300], coarse, stf_end - 64)
    mf = sync.matched_filter(segment, 64 + phy.LTF_GI + phy.FFT_SIZE - cfg.search_lead,
                             2 * cfg.search_half_width + cfg.energy_window)
    span = np.convolve(mf ** 2, np.ones(cfg.bound_span), mode="valid")
    return float(np.sqrt(span.max() / cfg.bound_span)) / cfg.bound_rms[capture.shape[0] - 1]


def model_acquisition(capture, starts, chains, narrow):
    """The model receiver's acquisition of the packet at each start, or None.

    capture is at 20 MS/s and starts at the processing rate.
    """
    cfg = rx.RxConfig(n_chains=chains, n_streams=4, chain_mask=(1 << chains) - 1, narrow=narrow)
    found = [r.acq for r in rx.receive(capture, cfg) if r.acq is not None]
    out = []
    for start in starts:
        near = [acq for acq in found if 0 <= acq.stf_end - start < phy.STF_LEN + 64]
        out.append(near[0] if near else None)
    return out


def no_ltf_case(chains, seed):
    """A packet with its long training cut out, followed by a normal packet."""
    rng = np.random.default_rng(seed)
    wave, info = transmit(TxParams(length=60, mcs=2), rng=rng)
    cut = np.concatenate([wave[:, :phy.STF_LEN], wave[:, phy.STF_LEN + phy.LTF_LEN:]], axis=1)
    capture, _, start = channel.simulate(cut, rng, n_rx=chains, snr_db=30.0, cfo_hz=50e3)
    return capture, [(start, cut.shape[1], False)]


def qualifies(capture, stf_start):
    """The model's plateau rule qualifies once, inside the short training."""
    cfg = sync.SyncConfig()
    metric, _ = sync.delay_correlation(capture, cfg.corr_length)
    found = sync.plateaus(metric, sync.moving_power(capture, cfg.corr_length), cfg)
    hits = [p.qualify for p in found if p.qualify is not None]
    return len(hits) == 1 and stf_start <= hits[0] < stf_start + phy.STF_LEN


def late_case(chains, seed, qualify, snr):
    """Four packets whose short training starts so late that the plateau qualifies at qualify.

    At 3 dB a cut short training does not always hold a plateau, so a packet is
    drawn again until the model's plateau rule qualifies once inside it.
    """
    rng = np.random.default_rng(seed)
    cut = qualify - QUALIFY_OFFSET
    parts = []
    packets = []
    position = 0
    while len(parts) < 4:
        wave, _ = transmit(TxParams(length=60, mcs=2), rng=rng)
        capture, _, start = channel.simulate(wave[:, cut:], rng, n_rx=chains, snr_db=snr,
                                             cfo_hz=LATE_CFO, tail=0)
        if not qualifies(capture, start - cut):
            continue
        parts.append(capture)
        packets.append((position + start - cut, wave.shape[1], True))
        position += capture.shape[1]
    tail = channel.awgn(rng, chains, 400, channel.db_to_power(-30.0 - snr))
    return np.concatenate(parts + [tail], axis=1), packets


def stray_case(chains, seeds, acquired=False):
    """The model's stray_trigger case at 3 dB on each seed, one after the other.

    Returns the capture, the real packets, the stray bursts and the packets that the
    model receiver loses as well. A seed whose burst gives the model no detection is
    left out. With acquired set, a packet counts as lost only when the model does
    not acquire it, so one whose payload CRC fails at 3 dB must be acquired too.
    """
    parts = []
    packets = []
    strays = []
    lost = []
    position = 0
    for seed in seeds:
        try:
            case = cases.build("stray_trigger", seed, [f"n_rx={chains}"])
        except ValueError:
            print(f"stray seed {seed}: the burst gives no detection, left out")
            continue
        trigger, sent = case.sent
        results = rx.receive(case.samples, rx.RxConfig(n_chains=chains, chain_mask=case.chain_mask))
        level = bound_level(case.samples, sent.start)
        kept = [r for r in results if abs(r.start - sent.start) < 40 and
                (r.cause != rx.CAUSE_ACQ_TIMEOUT if acquired else r.cause == 0 and r.pay_crc_ok)]
        if not kept:
            print(f"stray seed {seed}: the model loses the packet")
            lost.append(len(packets))
        elif level is not None and abs(level - 1) < BOUND_MARGIN:
            print(f"stray seed {seed}: T2 energy at {level:.3f} of the bound, either outcome taken")
            lost.append(len(packets))
        print(f"stray seed {seed}: packet {len(packets)}")
        packets.append((position + sent.start, sent.info.n_samples, True))
        strays.append((position + trigger.start, position + sent.start))
        parts.append(case.samples)
        position += case.samples.shape[1]
    return np.concatenate(parts, axis=1), packets, strays, lost


def main(argv):
    out = Path(argv[1])
    options = dict(arg.split("=", 1) for arg in argv[2:] if "=" in arg)
    name = options.get("case", "mp10")
    chains = int(options.get("chains", "4"))

    late = name.startswith("late")
    strays = []
    lost = []
    window = TIMEOUT
    offsets = None
    if name == "noltf":
        capture, packets = no_ltf_case(chains, 71)
        narrow = False
        cfo_hz = 50e3
        snr = 30
    elif name == "stray":
        first, last = (int(v) for v in options["seeds"].split(":"))
        capture, packets, strays, lost = stray_case(chains, range(first, last + 1),
                                                    options.get("acquired") == "1")
        narrow = False
        cfo_hz = 0.0
        snr = 3
    elif name == "window":
        window = 16 * int(options["window"])
        capture, packets = window_case(chains, 72)
        narrow = False
        cfo_hz = WINDOW_CFO
        snr = 30
    elif name == "twopath":
        capture, packets = two_path_case(chains)
        offsets = [packet[3] for packet in packets]
        packets = [packet[:3] for packet in packets]
        narrow = False
        cfo_hz = 0.0
        snr = 30
    elif late:
        qualify = int(options["qualify"])
        snr = int(options["snr"])
        capture, packets = late_case(chains, 80 + qualify + snr, qualify, snr)
        narrow = False
        cfo_hz = LATE_CFO
    else:
        settings, seed = CASES[name]
        case = cases.build("burst", seed, settings + [f"n_rx={chains}"])
        capture = case.samples
        narrow = case.narrow
        keys = dict(item.split("=") for item in settings)
        cfo_hz = float(keys["cfo"])
        snr = int(float(keys["snr"]))
        packets = [(sent.start, sent.info.n_samples, True) for sent in case.sent]

    # The bench feeds the processing rate, so narrow captures go through the model's decimator
    scale = 1
    fs = phy.FS
    full_rate = capture
    if narrow:
        capture = sync.decimate(capture)
        scale = 2
        fs = phy.FS_NARROW
    cfo = int(round(cfo_hz / fs * 2 ** 24))
    # Detections later than this into the short training may time out
    timeout_after = NEVER
    if late:
        timeout_after = LATEST_DECODE if chains > 1 or snr > 3 else -1
    widen = np.sqrt(4 / chains)
    coarse_hz, fine_hz = LOW_SNR_TOLERANCE[snr] if snr in LOW_SNR_TOLERANCE else (COARSE_TOLERANCE[snr],
                                                                           FINE_TOLERANCE[snr])
    coarse_tolerance = int(round(widen * coarse_hz / fs * 2 ** 24))
    fine_tolerance = int(round(widen * fine_hz / fs * 2 ** 24))
    acquisitions = model_acquisition(full_rate, [start // scale for start, _, _ in packets], chains,
                                     narrow)

    if offsets is None:
        offsets = [cfo_hz] * len(packets)
    alternates = []
    lines = [f"chains {chains}", f"narrow {int(narrow)}",
             f"timeout {window}", f"checks {int(snr >= 10 and not late)} {timeout_after}", f"cfo {cfo}",
             f"tolerance {coarse_tolerance} {fine_tolerance}",
             f"packets {len(packets)}"]
    for number, ((start, length, has_ltf), offset_hz) in enumerate(zip(packets, offsets)):
        applied = int(round(offset_hz / fs * 2 ** 24))
        first = start // scale
        stf_end = first + phy.STF_LEN
        # The unit derotates the sets it searches with its own running coarse estimate,
        # so the rule is the model's acquisition, which searches at the coarse estimate.
        # Without one it is the rule on the ideally derotated capture.
        acq = acquisitions.pop(0)
        segment = sync.rotate(capture[:, stf_end - 64:stf_end + 300], offset_hz / fs, stf_end - 64)
        rule = fine_rule(segment, 64)
        if not has_ltf:
            rule = -1
        elif acq is not None:
            rule = acq.t1_start
        elif rule is not None:
            rule += stf_end - 64
        else:
            rule = stf_end + phy.LTF_GI
        # Where the model's path tests sit within their tie margins, the design may take
        # another candidate
        if has_ltf and acq is not None:
            alternates += [(number, t1) for t1 in acq.alternates]
        estimate = applied if acq is None or snr < 30 else int(round(acq.cfo * 2 ** 24))
        lines.append(f"packet {first} {first + length // scale} {stf_end + phy.LTF_GI} {rule} {estimate} "
                     f"{applied}")

    lines += [f"stray {start} {end}" for start, end in strays]
    lines += [f"optional {p}" for p in lost]
    lines += [f"alternate {p} {t1}" for p, t1 in alternates]
    out.mkdir(parents=True, exist_ok=True)
    (out / "expect.txt").write_text("\n".join(lines) + "\n")
    cases.write_wave(out / "wave.txt", capture)
    print(f"{name}: {capture.shape[1]} samples, {len(packets)} packets, cfo {cfo}")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
