"""Named test cases: received captures with their expected records."""

import importlib.util
from dataclasses import dataclass, field, replace
from pathlib import Path

import numpy as np
from scipy.signal import resample_poly

from . import channel, phy, sync
from .tx import TxParams, transmit

# CTRL register (offset 0x004): ENABLE bit 0, NARROW bit 1, CHAIN_MASK bits 7:4
CTRL_ADDRESS = 0x004
CTRL_ENABLE = 1 << 0
CTRL_NARROW = 1 << 1
CTRL_CHAIN_MASK_LSB = 4

# ACQ (WINDOW bits 7:0, FINE_FRACTION 11:8) and PKT (PREEMPT_MARGIN 7:0, LOSS_THRESHOLD 15:8, LOSS_TIME 23:16)
ACQ_ADDRESS = 0x018
ACQ_RESET = 0x00000818
ACQ_FINE_FRACTION_LSB = 8
PKT_ADDRESS = 0x01C
PKT_RESET = 0x040A0A06
PKT_LOSS_THRESHOLD_LSB = 8
PKT_LOSS_TIME_LSB = 16

CAUSE_NONE = 0
CAUSE_ACQ_TIMEOUT = 1
CAUSE_HDR_CRC = 2
CAUSE_UNSUPPORTED = 3
CAUSE_PREEMPTED = 4
CAUSE_SIGNAL_LOST = 5
CAUSE_DISABLED = 7

RSSI_ABSENT = -128

# AGC register defaults: the locked gain puts the strongest chain at TARGET dB
# below full scale, and RSSI is referred to gain 64
AGC_TARGET = 20
GAIN_REFERENCE = 64
GAIN_MAX = 127

# Keys every case takes. Units are ns for delay_spread, Hz for cfo, ppm for sco,
# dBFS for level (mean received power per chain), dB against the noise for snr
# and the *_inr keys, and samples for gap. phase is the input sample that the
# narrow-mode decimator keeps first, 0 or 1, which the bench plays. scrambler 0 draws a seed, mask 0
# enables every chain, and streams is the receiver's stream limit. The sample
# clock offset runs on across the whole capture, so later packets arrive
# earlier by the accumulated drift. acq_window and loss_time are ACQ.WINDOW and
# PKT.LOSS_TIME, written before the capture when either differs from its reset value.
COMMON = dict(length=100, mcs=4, nss=1, sgi=0, bf=0, narrow=0, n_rx=4, n_tx=0, snr=30.0,
              delay_spread=50.0, cfo=0.0, sco=0.0, level=-30.0, gap=400, scrambler=0,
              mask=0, streams=4, channel="multipath", clip=0, band=12, depth=0.05, paired=0,
              phase=0, acq_window=24, loss_time=10)

EXTRA = {
    "single": dict(tone_inr=None, tone_freq=1e6, interferer_inr=None, interferer_freq=0.0),
    "burst": dict(count=4, interferer_inr=None, interferer_freq=0.0),
    "noise": dict(duration=200000),
    "tone": dict(tone_len=20000, tone_freq=1e6, tone_inr=10.0),
    "hdr_crc_fail": dict(follow=1, first_level=None, first_mcs=-1, first_length=0, spread=0),
    "unsupported": dict(kind="mcs", follow=1),
    "preempt": dict(rise=10.0, at=0.5, lost=0.0, first_length=0, first_mcs=-1),
    "signal_loss": dict(at=0.5, follow=1, rest=40, lost_at=0),
    "stray_trigger": dict(snr=3.0, mcs=0, stray_len=0, after=50, left=90),
    "order": dict(after=20, stray_len=160, weak_snr=8.0, rest=100),
    "disable": dict(off=0, past=0, rest=20, after=40, rewrite=0.0, flip=CTRL_ENABLE),
}

# One draw of a 50 ns channel that reaches every chain with the same response up to a
# complex gain. Its two strong paths 2 samples apart gave a late fine boundary.
TWO_PATH_TAPS = np.array([
    [0.137 - 0.563j, -0.155 - 0.144j, 0.471 + 0.143j, 0.035 - 0.046j, 0.042 - 0.076j,
     0.040 + 0.019j, -0.062 + 0.053j, 0.018 + 0.022j, -0.020 + 0.008j, -0.018 - 0.014j],
    [-0.084 - 0.473j, -0.165 - 0.057j, 0.406 - 0.049j, 0.011 - 0.046j, 0.007 - 0.071j,
     0.037 + 0.001j, -0.030 + 0.061j, 0.021 + 0.010j, -0.013 + 0.013j, -0.018 - 0.005j],
    [0.548 - 0.511j, -0.065 - 0.265j, 0.407 + 0.490j, 0.070 - 0.025j, 0.100 - 0.051j,
     0.030 + 0.048j, -0.105 + 0.013j, 0.004 + 0.037j, -0.027 - 0.006j, -0.009 - 0.028j],
    [-0.261 - 0.942j, -0.346 - 0.084j, 0.813 - 0.177j, 0.013 - 0.095j, 0.000 - 0.146j,
     0.074 - 0.006j, -0.048 + 0.129j, 0.045 + 0.017j, -0.023 + 0.028j, -0.038 - 0.006j],
])


# Delay of the strong path of the late_peak channel. It lies within the 4 positions
# ahead of the peak that the first-path rule searches, so the fine fraction decides
# whether the weak first path counts.
LATE_PEAK_DELAY = 4


@dataclass
class Sent:
    """One packet on the air and the record the transmitter side predicts.

    info is None for a burst that is not a packet but still gives a record.
    """
    start: int
    info: object
    narrow: bool
    rssi: list
    cfo: int
    sco: int
    cause: int = CAUSE_NONE
    hdr_crc_ok: int = 1
    pay_crc_ok: int = 1
    delivered: int = None


@dataclass
class Case:
    """A capture (n_rx x M at 20 MS/s) with what was sent and the receiver setup."""
    samples: np.ndarray
    sent: list
    n_chains: int
    n_streams: int
    chain_mask: int
    narrow: bool
    registers: list = field(default_factory=list)
    phase: int = 0
    # Register writes timed on the capture: (input sample, address, data, pending),
    # where pending names the packet whose record must not have arrived yet, or -1
    # (see _write_line for the other items)
    writes: list = field(default_factory=list)
    # Acquisition settings of the model receiver, the defaults when None
    acquisition: object = None


def parse_settings(name, settings):
    """Case options from the defaults and key=value strings."""
    if name not in EXTRA:
        raise KeyError(f"unknown case {name}; cases: {', '.join(sorted(EXTRA))}")
    opts = dict(COMMON, **EXTRA[name])
    for item in settings or []:
        key, _, value = item.partition("=")
        if key not in opts:
            raise KeyError(f"case {name} has no key {key}")
        default = opts[key]
        if default is None:
            opts[key] = float(value)
        elif isinstance(default, str):
            opts[key] = value
        elif isinstance(default, int):
            opts[key] = int(value, 0)
        else:
            opts[key] = float(value)
    return opts


def record_cfo(cfo_hz, narrow):
    fs = phy.FS_NARROW if narrow else phy.FS
    return int(round(cfo_hz / fs * 2 ** 24))


def record_sco(sco_ppm):
    return int(round(sco_ppm * 1e-6 * 2 ** 24))


def rssi_of(received, mask):
    """Per-chain RSSI of a noise-free received packet, absent or disabled chains at -128."""
    levels = [int(np.clip(round(p), -127, 127)) for p in channel.chain_power_db(received)]
    levels += [RSSI_ABSENT] * (4 - len(levels))
    return [level if mask >> c & 1 else RSSI_ABSENT for c, level in enumerate(levels)]


def _channel(opts, rng, n_tx):
    kind = opts["channel"]
    n_rx = opts["n_rx"]
    if kind == "multipath":
        return channel.multipath(rng, n_rx, n_tx, opts["delay_spread"] * 1e-9)
    if kind == "per_chain":
        return channel.multipath_per_chain(rng, n_rx, n_tx, opts["delay_spread"] * 1e-9)
    if kind == "flat":
        return channel.flat(rng, n_rx, n_tx)
    if kind == "los":
        return channel.line_of_sight(rng, n_rx, n_tx)
    if kind == "identity":
        return channel.fixed(np.eye(n_rx, n_tx))
    if kind == "cover":
        return channel.cover_cancel(n_rx, n_tx)
    if kind == "singular":
        return _singular(rng, n_rx, n_tx, opts)
    if kind == "two_path":
        return channel.Channel(TWO_PATH_TAPS[:n_rx, None, :].repeat(n_tx, axis=1))
    if kind == "late_peak":
        return _late_peak(rng, n_rx, n_tx)
    raise ValueError(f"unknown channel {kind}")


def _late_peak(rng, n_rx, n_tx):
    """A first path and one twice as strong LATE_PEAK_DELAY samples after it, random phases."""
    taps = np.zeros((n_rx, n_tx, LATE_PEAK_DELAY + 1), complex)
    taps[:, :, 0] = 0.5 * np.exp(2j * np.pi * rng.random((n_rx, n_tx)))
    taps[:, :, LATE_PEAK_DELAY] = np.exp(2j * np.pi * rng.random((n_rx, n_tx)))
    return channel.Channel(taps / np.sqrt(1.25))


def _singular(rng, n_rx, n_tx, opts):
    """Multipath channel whose second column nearly equals the first across a band.

    Column 1 is column 0 plus u (depth + 1 - exp(-j 2 pi (k - band) / 64)), so
    on subcarriers near band the two columns are parallel to within depth and
    the matrix is near-singular there.
    """
    link = channel.multipath(rng, n_rx, n_tx, opts["delay_spread"] * 1e-9)
    if n_tx < 2:
        return link
    taps = np.zeros((n_rx, n_tx, max(link.taps.shape[2], 2)), complex)
    taps[:, :, :link.taps.shape[2]] = link.taps
    spread = (rng.normal(size=n_rx) + 1j * rng.normal(size=n_rx)) / np.sqrt(2)
    taps[:, 1] = taps[:, 0]
    taps[:, 1, 0] += (1 + opts["depth"]) * spread
    taps[:, 1, 1] -= np.exp(2j * np.pi * opts["band"] / phy.FFT_SIZE) * spread
    taps[:, 1] /= np.sqrt(2 + (1 + opts["depth"]) ** 2)
    return channel.Channel(taps)


def _packet(opts, rng, level=None, link=None, **changes):
    """Transmit one packet and propagate it; returns (received, Sent, link)."""
    nss = opts["nss"]
    bf = bool(opts["bf"])
    n_tx = opts["n_tx"] or (4 if bf else nss)
    narrow = bool(opts["narrow"])
    if link is None:
        link = _channel(opts, rng, n_tx)
    seed = opts["scrambler"] or int(rng.integers(1, 128))
    params = TxParams(length=opts["length"], mcs=opts["mcs"], nss=nss, short_gi=bool(opts["sgi"]),
                      beamformed=bf, seed=seed, narrow=narrow, n_tx=n_tx,
                      bf_channel=link.freq_response(narrow) if bf else None)
    for key, value in changes.items():
        setattr(params, key, value)
    wave, info = transmit(params, rng=rng)
    level = opts["level"] if level is None else level
    received = channel.propagate(wave, link, level, opts["cfo"], 0.0, rng)
    sent = Sent(start=0, info=info, narrow=narrow, rssi=rssi_of(received, _mask(opts)),
                cfo=record_cfo(opts["cfo"], narrow), sco=record_sco(opts["sco"]),
                delivered=opts["length"])
    return received, sent, link


def _mask(opts):
    return opts["mask"] or (1 << opts["n_rx"]) - 1


def _noise_power(opts):
    return channel.db_to_power(opts["level"] - opts["snr"])


def _assemble(opts, rng, parts, total, noise=None):
    """Place (received, Sent, start) parts on a capture, add noise, clip.

    Starts are in transmitter samples. The clock offset is applied to the sum,
    and every Sent gets its start in receiver samples.
    """
    capture = np.zeros((opts["n_rx"], total), complex)
    for received, sent, start in parts:
        channel.place(capture, received, start)
        if sent is not None:
            sent.start = int(round(channel.sco_position(start, opts["sco"])))
    capture = channel.apply_sco(capture, opts["sco"])
    if noise is None:
        # A paired draw takes the same noise samples whatever the clock offset does to the
        # capture's length, so runs with and without offsets see the same noise
        length = total + 64 + total // 10000 if opts["paired"] else capture.shape[1]
        noise = channel.awgn(rng, opts["n_rx"], length, _noise_power(opts))
    capture += noise[:, :capture.shape[1]]
    if opts["clip"]:
        capture = channel.saturate(capture)
    return capture


def _finish(opts, capture, sent):
    mask = _mask(opts)
    narrow = bool(opts["narrow"])
    case = Case(samples=capture, sent=sent, n_chains=opts["n_rx"], n_streams=opts["streams"],
                chain_mask=mask, narrow=narrow, phase=opts["phase"] if narrow else 0)

    # ENABLE resets to 0, so every case switches the receiver on
    case.registers.append((CTRL_ADDRESS, _ctrl(opts)))

    # Supervision settings away from their reset values
    if (opts["acq_window"], opts["loss_time"]) != (COMMON["acq_window"], COMMON["loss_time"]):
        case.acquisition = sync.SyncConfig(window=16 * opts["acq_window"],
                                           loss_time=16 * opts["loss_time"])
        case.registers.append((ACQ_ADDRESS, ACQ_RESET & ~0xFF | opts["acq_window"]))
        case.registers.append((PKT_ADDRESS, PKT_RESET & ~(0xFF << PKT_LOSS_TIME_LSB)
                               | opts["loss_time"] << PKT_LOSS_TIME_LSB))
    return case


def _ctrl(opts):
    narrow = CTRL_NARROW if opts["narrow"] else 0
    return CTRL_ENABLE | narrow | (_mask(opts) << CTRL_CHAIN_MASK_LSB)


def _aborted_bytes(sent, start, cut):
    """Whole words of payload carried by the data symbols complete before sample cut."""
    info = sent.info
    scale = 2 if sent.narrow else 1
    gi = phy.GI_SHORT if info.fields["sgi"] else phy.GI_LONG
    data_start = start + info.offsets["data"]
    symbols = max(0, (cut - data_start) // ((phy.FFT_SIZE + gi) * scale))
    ndbps = phy.MCS_TABLE[info.fields["mcs"]].ndbps
    bits = symbols * info.fields["nss"] * ndbps
    return min(info.fields["length"], bits // 8) // 4 * 4


# Cases

def case_single(opts, rng):
    received, sent, _ = _packet(opts, rng)
    gap = opts["gap"]
    capture = _assemble(opts, rng, [(received, sent, gap)], received.shape[1] + 2 * gap)
    n_rx, total = capture.shape
    if opts["tone_inr"] is not None:
        capture += channel.tone(rng, n_rx, total, opts["tone_freq"],
                                _noise_power(opts) * channel.db_to_power(opts["tone_inr"]))
    if opts["interferer_inr"] is not None:
        power = _noise_power(opts) * channel.db_to_power(opts["interferer_inr"])
        capture += channel.ofdm_interferer(rng, n_rx, total, power, opts["interferer_freq"])
    return _finish(opts, capture, [sent])


def case_burst(opts, rng):
    gap = opts["gap"]
    parts = []
    start = gap
    link = None
    for _ in range(opts["count"]):
        received, sent, link = _packet(opts, rng, link=link)
        parts.append((received, sent, start))
        start += received.shape[1] + gap
    capture = _assemble(opts, rng, parts, start)

    # A continuous interferer from the first sample to the last
    if opts["interferer_inr"] is not None:
        power = _noise_power(opts) * channel.db_to_power(opts["interferer_inr"])
        capture += channel.ofdm_interferer(rng, opts["n_rx"], capture.shape[1], power,
                                           opts["interferer_freq"])
    return _finish(opts, capture, [p[1] for p in parts])


def case_noise(opts, rng):
    capture = _assemble(opts, rng, [], opts["duration"])
    return _finish(opts, capture, [])


def case_tone(opts, rng):
    received, sent, _ = _packet(opts, rng)
    gap = opts["gap"]
    tone_end = gap + opts["tone_len"]
    start = tone_end + gap
    capture = _assemble(opts, rng, [(received, sent, start)], start + received.shape[1] + gap)
    burst = channel.tone(rng, opts["n_rx"], opts["tone_len"], opts["tone_freq"],
                         _noise_power(opts) * channel.db_to_power(opts["tone_inr"]))
    channel.place(capture, burst, gap)
    return _finish(opts, capture, [sent])


def _faulty_then_good(opts, rng, faulty_opts, **changes):
    gap = opts["gap"]
    bad, bad_sent, _ = _packet(faulty_opts, rng, **changes)
    parts = [(bad, bad_sent, gap)]
    start = gap + bad.shape[1] + gap
    for index in range(opts["follow"]):
        good_opts = opts
        if opts.get("spread"):
            good_opts = dict(opts, mcs=(opts["mcs"] + 3 * index) % 8,
                             length=int(rng.integers(20, 101)))
        good, good_sent, _ = _packet(good_opts, rng)
        parts.append((good, good_sent, start))
        start += good.shape[1] + gap
    capture = _assemble(opts, rng, parts, start)
    return capture, [p[1] for p in parts]


def case_hdr_crc_fail(opts, rng):
    """A packet whose header CRC fails, then follow packets gap samples apart.

    first_level, first_mcs and first_length give the first packet its own level,
    MCS and length. With spread set, the MCS steps by 3 from packet to packet
    after the first and each length is drawn from 20 to 100 bytes.
    """
    faulty = dict(opts, mcs=opts["mcs"] if opts["first_mcs"] < 0 else opts["first_mcs"],
                  length=opts["first_length"] or opts["length"])
    capture, sent = _faulty_then_good(opts, rng, faulty, header_crc_error=True,
                                      level=opts["first_level"])
    bad = sent[0]
    bad.cause, bad.hdr_crc_ok, bad.pay_crc_ok, bad.delivered = CAUSE_HDR_CRC, 0, 0, 0
    return _finish(opts, capture, sent)


def case_unsupported(opts, rng):
    kind = opts["kind"]
    faulty = opts
    changes = {}
    if kind == "mcs":
        changes = dict(header_override={"mcs": 9})
    elif kind == "ldpc":
        changes = dict(header_override={"ldpc": 1})
    elif kind == "seed":
        changes = dict(header_override={"seed": 0})
    elif kind == "mcs8":
        changes = dict(header_override={"mcs": 8})
    elif kind == "stbc":
        changes = dict(header_override={"stbc": 1})
    elif kind == "bw40":
        changes = dict(header_override={"bw40": 1})
    elif kind == "length4":
        changes = dict(header_override={"length": 4})
    elif kind == "streams":
        # One stream more than the enabled chains (two unless mask is set)
        if not opts["mask"]:
            opts = dict(opts, mask=0x3)
        enabled = bin(opts["mask"]).count("1")
        faulty = dict(opts, nss=min(enabled + 1, phy.MAX_STREAMS), bf=0, n_tx=0)
    else:
        raise ValueError(f"unknown unsupported kind {kind}")
    capture, sent = _faulty_then_good(opts, rng, faulty, **changes)
    sent[0].cause, sent[0].pay_crc_ok, sent[0].delivered = CAUSE_UNSUPPORTED, 0, 0
    return _finish(opts, capture, sent)


def case_preempt(opts, rng):
    """A packet preempted by one rise dB stronger, a fraction at of the way through its payload.

    With lost set, the stronger packet's signal vanishes that fraction of the way
    through its own payload. first_length and first_mcs, when set, give the first
    packet a length and an MCS of its own.
    """
    gap = opts["gap"]
    first_mcs = opts["mcs"] if opts["first_mcs"] < 0 else opts["first_mcs"]
    first, first_sent, _ = _packet(dict(opts, length=opts["first_length"] or opts["length"],
                                        mcs=first_mcs), rng)
    second, second_sent, _ = _packet(opts, rng, level=opts["level"] + opts["rise"])
    data = first_sent.info.offsets["data"]
    cut = gap + data + int(opts["at"] * (first_sent.info.n_samples - data))
    if opts["lost"]:
        second_data = second_sent.info.offsets["data"]
        vanish = second_data + int(opts["lost"] * (second_sent.info.n_samples - second_data))
        second = channel.signal_loss(second, vanish)
        second_sent.cause, second_sent.pay_crc_ok = CAUSE_SIGNAL_LOST, 0
        second_sent.delivered = _aborted_bytes(second_sent, cut, cut + vanish)
    parts = [(first, first_sent, gap), (second, second_sent, cut)]
    capture = _assemble(opts, rng, parts, cut + second.shape[1] + gap)
    first_sent.cause, first_sent.pay_crc_ok = CAUSE_PREEMPTED, 0
    first_sent.delivered = _aborted_bytes(first_sent, gap, cut)
    return _finish(opts, capture, [first_sent, second_sent])


def case_signal_loss(opts, rng):
    """A packet whose signal vanishes, then optionally one that decodes.

    The signal vanishes a fraction at of the way through the payload, or, with
    lost_at set, that many samples (at the processing rate) after the packet's
    first sample. The loss monitor runs from the fine boundary, so a packet that
    vanishes before its T2 closes on the acquisition timeout.
    """
    gap = opts["gap"]
    received, sent, _ = _packet(opts, rng)
    data = sent.info.offsets["data"]
    scale = 2 if opts["narrow"] else 1
    supervision = sync.SyncConfig()
    if opts["lost_at"]:
        cut = opts["lost_at"] * scale
    else:
        cut = data + int(opts["at"] * (sent.info.n_samples - data))
    received = channel.signal_loss(received, cut)
    closed = cut + (supervision.loss_time + supervision.corr_length) * scale

    # A loss before T2 leaves no fine boundary, and the close comes at the
    # timeout, at most a short training plus the window after the packet's start
    sent.pay_crc_ok = 0
    if cut < (phy.STF_LEN + phy.LTF_GI + phy.FFT_SIZE) * scale:
        sent.cause, sent.hdr_crc_ok, sent.delivered = CAUSE_ACQ_TIMEOUT, 0, 0
        closed = (phy.STF_LEN + supervision.window) * scale

    # A packet that ends before the loss time runs out closes normally
    elif closed < sent.info.n_samples:
        sent.cause = CAUSE_SIGNAL_LOST
        sent.delivered = _aborted_bytes(sent, gap, gap + cut)
    parts = [(received, sent, gap)]
    end = gap + received.shape[1] + gap

    # The next packet starts once the loss time and one power window have run out
    if opts["follow"]:
        early = sent.cause in (CAUSE_SIGNAL_LOST, CAUSE_ACQ_TIMEOUT)
        start = gap + (closed if early else received.shape[1])
        start += opts["rest"] * scale
        follow, follow_sent, _ = _packet(opts, rng)
        parts.append((follow, follow_sent, start))
        end = start + follow.shape[1] + gap
    capture = _assemble(opts, rng, parts, end)
    return _finish(opts, capture, [p[1] for p in parts])


def _detection_index(opts, capture):
    """Index of the first detection the receiver takes in capture, in input samples."""
    mask = _mask(opts)
    chains = [c for c in range(capture.shape[0]) if mask >> c & 1]
    raw = capture[chains]
    scale = 1
    if opts["narrow"]:
        raw = sync.decimate(raw, opts["phase"])
        scale = 2
    cfg = sync.SyncConfig()
    metric, _ = sync.delay_correlation(raw, cfg.corr_length)
    power = sync.moving_power(raw, cfg.corr_length)
    detection = sync.next_detection(sync.plateaus(metric, power, cfg), 0, cfg)
    return None if detection is None else detection.index * scale + (opts["phase"] if opts["narrow"] else 0)


def case_stray_trigger(opts, rng):
    """A burst of short training that times out, then a packet inside its window.

    The packet is placed so that `left` samples of its short training remain
    when the burst's acquisition times out. By default the burst ends `after`
    samples before the packet; stray_len sets its length instead.
    """
    gap = opts["gap"]
    scale = 2 if opts["narrow"] else 1
    cfg = sync.SyncConfig()
    received, sent, link = _packet(opts, rng)

    # short training from every antenna of the link, four times as long as needed
    body = np.array([phy.stf_field(phy.LEGACY_SHIFTS[a])[:phy.STF_PERIOD] for a in range(link.n_tx)])
    burst = np.tile(body / np.sqrt(link.n_tx), 4 * phy.STF_LEN // phy.STF_PERIOD)
    if opts["narrow"]:
        burst = resample_poly(burst, 2, 1, axis=1)
    longest = burst.shape[1]
    stray = channel.propagate(burst, link, opts["level"], opts["cfo"], 0.0, rng)

    # find the burst's detection on the noise the capture will carry
    total = gap + longest + (phy.STF_LEN + cfg.window) * scale + received.shape[1] + gap
    noise = channel.awgn(rng, opts["n_rx"], total, _noise_power(opts))
    probe = _assemble(opts, rng, [(stray, None, gap)], total, noise)
    detected = _detection_index(opts, probe)
    if detected is None:
        raise ValueError("the stray burst gives no detection; raise snr or level")
    timeout = detected + cfg.window * scale
    start = timeout - (phy.STF_LEN - opts["left"]) * scale
    length = opts["stray_len"] or start - opts["after"] - gap
    if gap + length <= detected or gap + length > start:
        raise ValueError(f"stray_len {length} must cover the detection and end before the packet")

    stray = stray[:, :length]
    trigger = Sent(start=gap, info=None, narrow=bool(opts["narrow"]), rssi=[RSSI_ABSENT] * 4,
                   cfo=record_cfo(opts["cfo"], opts["narrow"]), sco=0, cause=CAUSE_ACQ_TIMEOUT,
                   hdr_crc_ok=0, pay_crc_ok=0, delivered=0)
    capture = _assemble(opts, rng, [(stray, trigger, gap), (received, sent, start)],
                        start + received.shape[1] + gap, noise)
    return _finish(opts, capture, [trigger, sent])


def _stf_burst(opts, rng, link, length, level):
    """Short training alone from every antenna of link, cut to length samples."""
    body = np.array([phy.stf_field(phy.LEGACY_SHIFTS[a])[:phy.STF_PERIOD]
                     for a in range(link.n_tx)])
    repeats = -(-length // phy.STF_PERIOD)
    burst = np.tile(body / np.sqrt(link.n_tx), repeats)
    if opts["narrow"]:
        burst = resample_poly(burst, 2, 1, axis=1)
    return channel.propagate(burst, link, level, opts["cfo"], 0.0, rng)


def case_order(opts, rng):
    """Early closes behind packets that still drain.

    Packet A is followed, `after` samples past its end, by a false trigger
    (stray_len samples of short training at the packet level) that times out.
    Packet B then comes, and `after` samples past its end a weak packet whose
    short training arrives at weak_snr and whose long training is lost, which
    times out as well. Packet C closes the capture.
    """
    gap = opts["gap"]
    scale = 2 if opts["narrow"] else 1
    cfg = sync.SyncConfig()
    after = opts["after"] * scale
    rest = (phy.STF_LEN + cfg.window + opts["rest"]) * scale

    def timeout_record(start):
        return Sent(start=start, info=None, narrow=bool(opts["narrow"]), rssi=[RSSI_ABSENT] * 4,
                    cfo=record_cfo(opts["cfo"], opts["narrow"]), sco=0, cause=CAUSE_ACQ_TIMEOUT,
                    hdr_crc_ok=0, pay_crc_ok=0, delivered=0)

    first, first_sent, link = _packet(opts, rng)
    stray = _stf_burst(opts, rng, link, opts["stray_len"], opts["level"])
    second, second_sent, _ = _packet(opts, rng, link=link)
    weak_level = opts["level"] - opts["snr"] + opts["weak_snr"]
    weak = _stf_burst(opts, rng, link, phy.STF_LEN, weak_level)
    third, third_sent, _ = _packet(opts, rng, link=link)

    parts = []
    start = gap
    for wave, sent, pause in ((first, first_sent, after), (stray, timeout_record(0), rest),
                              (second, second_sent, after), (weak, timeout_record(0), rest),
                              (third, third_sent, gap)):
        parts.append((wave, sent, start))
        start += wave.shape[1] + pause
    capture = _assemble(opts, rng, parts, start)
    return _finish(opts, capture, [p[1] for p in parts])


def case_disable(opts, rng):
    """A packet with CTRL.ENABLE cleared part way through it, then one that decodes.

    ENABLE is cleared off samples after the first packet's start, or, with past
    set, that many samples after its last one, while it drains. It is set again
    rest samples after the later of that write and the packet's end, and the
    second packet starts after samples later. With rewrite set, CTRL is written
    again with its value unchanged that fraction of the way through the second
    packet's payload. flip gives the CTRL bits that the first write toggles, so
    it may change NARROW or CHAIN_MASK instead of clearing ENABLE. The capture
    runs in normal mode, where input and processing samples are the same.
    """
    if opts["narrow"]:
        raise ValueError("the disable case runs in normal mode only")
    gap = opts["gap"]
    first, first_sent, link = _packet(opts, rng)
    second, second_sent, _ = _packet(opts, rng, link=link)
    end = gap + first.shape[1]
    if opts["past"]:
        cleared = end + opts["past"]
    else:
        cleared = gap + opts["off"]
        first_sent.cause, first_sent.pay_crc_ok = CAUSE_DISABLED, 0
    enabled = max(cleared, end) + opts["rest"]
    start = enabled + opts["after"]
    capture = _assemble(opts, rng, [(first, first_sent, gap), (second, second_sent, start)],
                        start + second.shape[1] + gap)
    case = _finish(opts, capture, [first_sent, second_sent])

    ctrl = _ctrl(opts)
    case.writes = [(cleared, CTRL_ADDRESS, ctrl ^ opts["flip"], 0 if opts["past"] else -1),
                   (enabled, CTRL_ADDRESS, ctrl, -1)]
    if opts["rewrite"]:
        data = second_sent.info.offsets["data"]
        at = start + data + int(opts["rewrite"] * (second_sent.info.n_samples - data))
        case.writes.append((at, CTRL_ADDRESS, ctrl, -1))
    return case


CASES = {
    "disable": case_disable,
    "order": case_order,
    "single": case_single,
    "burst": case_burst,
    "noise": case_noise,
    "tone": case_tone,
    "hdr_crc_fail": case_hdr_crc_fail,
    "unsupported": case_unsupported,
    "preempt": case_preempt,
    "signal_loss": case_signal_loss,
    "stray_trigger": case_stray_trigger,
}


def build(name, seed, settings=None):
    """Run a named case with a fixed seed; returns a Case."""
    opts = parse_settings(name, settings)
    rng = np.random.default_rng(seed)
    return CASES[name](opts, rng)


# Expected records

@dataclass
class Expected:
    """One packet block of expect.txt."""
    start: int
    fields: tuple
    result: tuple
    rssi: list
    sinr: list
    cfo: int
    sco: int
    payload: bytes
    source: str
    header: int = None
    n_sym: int = None
    slips: int = None
    gain: int = None
    air: tuple = None
    truncated: tuple = None
    reach: int = None
    flush: str = None
    # The records with the fine boundary at the other candidates of a tie
    alternates: list = field(default_factory=list)


def receiver_available():
    return importlib.util.find_spec("dvr_model.rx") is not None


def _fields_of(sent):
    if sent.info is None:
        return (0, 0, 0, 0, 0, 0, int(sent.narrow))
    f = sent.info.fields
    return (f["length"], f["mcs"], f["nss"], f["sgi"], f["bf"], f["seed"], int(sent.narrow))


def _match(sent_list, start):
    # A detection belongs to the nearest packet whose short training it falls in
    near = []
    for sent in sent_list:
        scale = 2 if sent.narrow else 1
        if sent.info is not None and sent.start - 200 <= start <= sent.start + (phy.STF_LEN + 200) * scale:
            near.append(sent)
    return min(near, key=lambda sent: abs(sent.start - start), default=None)


def locked_gain(rssi, target=AGC_TARGET):
    """Gain index that puts the strongest enabled chain at target dB below full scale."""
    levels = [r for r in rssi if r != RSSI_ABSENT]
    if not levels:
        return None
    return int(np.clip(GAIN_REFERENCE - target - max(levels), 0, GAIN_MAX))


def _air(sent):
    """First and last sample of a packet on the capture."""
    if sent is None or sent.info is None:
        return None
    return (sent.start, sent.start + sent.info.n_samples - 1)


def _receiver_config(case, traceback_depth=None, candidates=False):
    from . import rx
    return rx.RxConfig(n_chains=case.n_chains, n_streams=case.n_streams,
                       chain_mask=case.chain_mask, narrow=case.narrow, phase=case.phase,
                       traceback_depth=traceback_depth, candidates=candidates,
                       acquisition=case.acquisition or sync.SyncConfig())


def _expected_of(case, result):
    """The expect.txt block of one of the model receiver's records."""
    sent = _match(case.sent, result.start)
    fields = _fields_of(sent) if sent else (0, 0, 0, 0, 0, 0, int(case.narrow))
    payload = bytes(result.payload)
    rssi = [int(v) for v in result.rssi] + [RSSI_ABSENT] * (4 - len(result.rssi))
    sinr = [int(v) for v in result.sinr] + [0] * (4 - len(result.sinr))
    header = phy.header_word(result.hdr) if result.hdr is not None else 0
    return Expected(start=sent.start if sent else int(result.start), fields=fields,
                    result=(int(result.cause), int(bool(result.hdr_crc_ok)),
                            int(bool(result.pay_crc_ok)), len(payload)),
                    rssi=rssi[:4], sinr=sinr[:4], cfo=int(result.cfo),
                    sco=int(result.sco), payload=payload, source="receiver",
                    header=header, n_sym=int(result.n_sym), slips=int(result.slips),
                    gain=locked_gain(rssi[:4]), air=_air(sent), reach=result.reach,
                    alternates=[_expected_of(case, other) for other in result.alternates])


def expected_from_receiver(case, traceback_depth=None, candidates=False):
    """Expected records from the floating-point receiver.

    traceback_depth decodes the payload with a sliding window of that many
    steps instead of full traceback. With candidates, a packet whose fine
    boundary sits on a tie also gets the records of the other candidates.
    """
    from . import rx
    cfg = _receiver_config(case, traceback_depth, candidates)
    return [_expected_of(case, result) for result in rx.receive(case.samples, cfg)]


def expected_from_sample(case, first, traceback_depth=None, candidates=False):
    """Expected records of a receiver that starts at input sample first.

    The model sees the capture from that sample on, as a receiver that is
    enabled or restarted there while a packet may already be on air, and the
    records keep the sample numbers of the whole capture. Normal mode only,
    where input and processing samples are the same.
    """
    if case.narrow:
        raise ValueError("expected_from_sample works in normal mode only")
    sent = [replace(s, start=s.start - first) for s in case.sent if s.start >= first]
    later = replace(case, samples=case.samples[:, first:], sent=sent, writes=[])
    expected = expected_from_receiver(later, traceback_depth, candidates)
    for e in expected:
        shift_expected(e, first)
    return expected


def shift_expected(e, first):
    """Move an expected record and its alternates by first input samples."""
    e.start += first
    if e.air is not None:
        e.air = (e.air[0] + first, e.air[1] + first)
    for other in e.alternates:
        shift_expected(other, first)


def closed_first(case, close, cause, traceback_depth=None):
    """The model's record of the capture's first packet closed on air at input sample close.

    The packet is acquired as the receiver acquires it, and the record keeps
    what the receiver knew by the close, with the onset of the event at the
    close itself. Before the falling edge of the short training the record has
    no acquisition estimate, so its CFO is 0. A tie of the fine boundary gives
    the records at the other candidates as well. Returns (Expected, events), where
    events gives the samples at which the record's fields change: detection,
    falling edge, fine join, header result, first tracker report, stream SINR,
    the ends of the data windows and every tracker report.
    """
    from . import rx
    if case.narrow:
        raise ValueError("closed_first works in normal mode only")
    cfg = _receiver_config(case, traceback_depth)
    scfg = cfg.acquisition
    chains = rx._enabled_chains(case.samples, cfg)
    raw = case.samples[chains]
    metric, products = sync.delay_correlation(raw, scfg.corr_length)
    power = sync.moving_power(raw, scfg.corr_length)
    detection = sync.next_detection(sync.plateaus(metric, power, scfg), 0, scfg)
    if detection is None:
        raise ValueError("the model finds no detection")
    coarse = sync.coarse_estimate(raw, metric, products, detection, scfg)
    sums = sync.coarse_sums(raw, metric, products, detection, scfg)
    acq = sync.acquire(raw, detection, metric, products, scfg,
                       None if coarse is None else coarse[1], sums)
    if acq is None or acq.t1_start > detection.index + scfg.window:
        raise ValueError("the model does not acquire the first packet")
    records = [rx._receive_packet(raw, acq, chains, cfg, 1, (close, cause, close))]
    for boundary in acq.alternates:
        forced = sync.acquire(raw, detection, metric, products, scfg,
                              None if coarse is None else coarse[1], sums, boundary=boundary)
        if forced is not None:
            records.append(rx._receive_packet(raw, forced, chains, cfg, 1, (close, cause, close)))
    for record in records:
        record.detected = detection.index
        if coarse is None or coarse[0] >= close:
            record.cfo = 0
    result = records[0]
    result.alternates = records[1:]

    # Sample of each change, from the model's budgets
    header_start = acq.t1_start + 2 * phy.FFT_SIZE
    training_start = header_start + phy.HDR_LEN
    report = rx._samples_after(rx.TRACK_DELAY_CYCLES, 1)
    header_windows = [header_start + n * phy.SYM_LONG + phy.SYM_LONG for n in range(phy.HDR_SYMS)]
    events = dict(detection=detection.index, falling_edge=coarse[0] if coarse else None,
                  fine_join=sync.fine_join(acq),
                  header=training_start - 1 + rx.header_delay(1),
                  tracked=header_windows[0] + report,
                  reports=[end + report for end in header_windows])
    if result.hdr is not None:
        fields = result.hdr
        nss = fields["nss"]
        gi = phy.GI_SHORT if fields["sgi"] else phy.GI_LONG
        data_start = training_start + phy.n_ltf(nss) * phy.SYM_LONG
        symbol = phy.FFT_SIZE + gi
        events["sinr"] = (data_start + symbol
                          + rx._samples_after(rx.DETECT_DELAY_CYCLES + phy.NUM_DATA * nss, 1))
        count = phy.n_sym(fields["length"], fields["mcs"], nss)
        events["windows"] = [data_start + i * symbol + symbol for i in range(count)]
        events["reports"] += [end + report for end in events["windows"]]
    return _expected_of(case, result), events


def expected_from_transmitter(case):
    """Expected records predicted from what was sent (no receiver model)."""
    out = []
    for sent in case.sent:
        payload = sent.info.payload[:sent.delivered] if sent.info else b""
        sinr = [0, 0, 0, 0]
        out.append(Expected(start=sent.start, fields=_fields_of(sent),
                            result=(sent.cause, sent.hdr_crc_ok, sent.pay_crc_ok, len(payload)),
                            rssi=sent.rssi, sinr=sinr, cfo=sent.cfo, sco=sent.sco,
                            payload=payload, source="transmitter"))
    return out


# Files

def write_wave(path, samples):
    samples = np.atleast_2d(samples)
    n_rx, total = samples.shape
    table = np.empty((total, 2 * n_rx))
    table[:, 0::2] = samples.real.T
    table[:, 1::2] = samples.imag.T
    with open(path, "w") as f:
        f.write(f"chains {n_rx} samples {total}\n")
        np.savetxt(f, table, fmt="%.8g")


def write_expect(path, expected, lost=None):
    lines = [f"packets {len(expected)}"]
    for index, e in enumerate(expected):
        lines += _block(f"packet {index} start {e.start}", e)

        # The other candidates of a tie keep what the case set on the packet
        for other in e.alternates:
            other = replace(other, truncated=e.truncated, flush=e.flush)
            lines += _block(f"alternate {index} start {other.start}", other)

    # Optional: detections the case loses for lack of a table entry or record space
    if lost is not None:
        lines.append(f"lost {lost}")
    Path(path).write_text("\n".join(lines) + "\n")


def _block(title, e):
    """Lines of one record block of expect.txt, from its title line to end."""
    lines = [title]
    lines.append("fields " + " ".join(str(v) for v in e.fields))
    result = "result " + " ".join(str(v) for v in e.result)
    # The testbench reads four numbers; the tag shows a prediction made without the receiver
    if e.source != "receiver":
        result += " " + e.source
    lines.append(result)
    lines.append("rssi " + " ".join(str(v) for v in e.rssi))
    lines.append("sinr " + " ".join(str(v) for v in e.sinr))
    lines.append(f"cfo {e.cfo} sco {e.sco}")

    # Optional lines, each read only when present
    if e.header is not None:
        lines.append(f"header {e.header:08x}")
    if e.n_sym is not None:
        lines.append(f"symbols {e.n_sym}")
    if e.slips is not None:
        lines.append(f"slips {e.slips}")
    if e.gain is not None:
        lines.append(f"gain {e.gain}")
    if e.air is not None:
        lines.append(f"air {e.air[0]} {e.air[1]}")
    if e.truncated is not None:
        lines.append(f"truncated {e.truncated[0]} {e.truncated[1]}")
    if e.reach is not None:
        lines.append(f"reach {e.reach}")
    if e.flush is not None:
        lines.append(f"flush {e.flush}")
    lines.append(f"payload {len(e.payload)}")
    for offset in range(0, len(e.payload), 32):
        lines.append(e.payload[offset:offset + 32].hex().upper())
    lines.append("end")
    return lines


def write_config(path, registers):
    lines = [f"write {address:03x} {data:08x}" for address, data in registers]
    Path(path).write_text("\n".join(lines) + "\n")


def write_files(out, case, expected, lost=None):
    """Write wave.txt, expect.txt and, when needed, config.txt of a built case."""
    out = Path(out)
    out.mkdir(parents=True, exist_ok=True)
    write_wave(out / "wave.txt", case.samples)
    write_expect(out / "expect.txt", expected, lost)
    config = out / "config.txt"
    if case.registers:
        write_config(config, case.registers)
    elif config.exists():
        config.unlink()
    writes = out / "writes.txt"
    if case.writes:
        writes.write_text("".join(_write_line(item) for item in case.writes))
    elif writes.exists():
        writes.unlink()


def _write_line(item):
    """One line of writes.txt.

    An item is (sample, address, data, pending), optionally with "on_air" to
    wait for STATUS.ON_AIR after the sample, ("close", first, last) for a
    packet on air that must leave the air between those two samples, or
    ("reset", sample, cycles) for rst_n held low that many cycles from the
    sample, after which the testbench writes config.txt again.
    """
    if item[0] in ("close", "reset"):
        return f"{item[0]} {item[1]} {item[2]}\n"
    sample, address, data, pending, *option = item
    return " ".join([f"write {sample} {address:03x} {data:08x} {pending}"] + option) + "\n"


def write_case(name, seed, out, settings=None, use_receiver=None):
    """Build a case and write wave.txt, expect.txt and, when needed, config.txt."""
    case = build(name, seed, settings)
    if use_receiver is None:
        use_receiver = receiver_available()
    expected = (expected_from_receiver(case, candidates=True) if use_receiver
                else expected_from_transmitter(case))
    write_files(out, case, expected)
    return case, expected


def write_plan(path, rows):
    """plan.txt for the top-level benches: one case folder per line with its host setup.

    Each row is (folder, ready_permille, stall_cycles, drain_cycles, noise_sigma,
    phase), where noise_sigma is the idle noise per real dimension that the
    transceiver model plays between and after the captures, and phase the
    input sample that the narrow-mode decimator must keep first.
    """
    lines = [f"{folder} {ready} {stall} {drain} {sigma:.6g} {phase}"
             for folder, ready, stall, drain, sigma, phase in rows]
    Path(path).write_text("\n".join(lines) + "\n")


# Sequences of cases for the top-level benches

def check_decoded(case, expected, causes=None):
    """Raise ValueError unless the model gives the causes wanted, in order.

    causes defaults to one decoded packet per sent packet. Every record with
    cause 0 must carry exactly the payload that was sent.
    """
    got = [e.result[0] for e in expected]
    want = causes if causes is not None else [CAUSE_NONE] * len(case.sent)
    if got != list(want):
        raise ValueError(f"the model gives causes {got}, the case needs {list(want)}")
    sent = {s.start: s for s in case.sent if s.info is not None}
    for e in expected:
        if e.result[0] == CAUSE_NONE and (e.start not in sent or e.payload != sent[e.start].info.payload):
            raise ValueError(f"the model does not decode the packet at sample {e.start}")


def write_sequence(out, entries, chains, streams):
    """Write one case folder per entry and the plan.txt that runs them in order.

    An entry is a dict with name, seed and settings, and optionally causes
    (see check_decoded, or "model" to take whatever the model gives), ready
    (permille), stall and drain (cycles), lost (detections lost for lack of
    space), traceback_depth (see expected_from_receiver), and adjust, a
    function of (case, expected) that may change the expected records and
    returns a dict of entry keys to override. redraw
    allows that many further seeds (seed + 1000, + 2000, ...) when the model
    does not give the causes, for cases that measure something other than the
    decoding. margin lists settings, each added after the entry's own, under
    which the model must give the causes on the same seed as well, so that a
    draw it decodes only just is redrawn. The records come from the entry's
    own settings.
    """
    out = Path(out)
    rows = []
    for index, entry in enumerate(entries):
        settings = list(entry.get("settings", [])) + [f"n_rx={chains}", f"streams={streams}"]
        for draw in range(entry.get("redraw", 0) + 1):
            case = build(entry["name"], entry["seed"] + 1000 * draw, settings)
            expected = expected_from_receiver(case, entry.get("traceback_depth"), candidates=True)
            if entry.get("causes") == "model":
                break
            try:
                check_decoded(case, expected, entry.get("causes"))
                for item in entry.get("margin", []):
                    harder = build(entry["name"], entry["seed"] + 1000 * draw, settings + [item])
                    check_decoded(harder, expected_from_receiver(harder, entry.get("traceback_depth")),
                                  entry.get("causes"))
                break
            except ValueError:
                if draw == entry.get("redraw", 0):
                    raise
        entry = dict(entry)
        if "adjust" in entry:
            entry.update(entry["adjust"](case, expected) or {})
        folder = f"case{index:02d}"
        write_files(out / folder, case, expected, entry.get("lost"))
        opts = parse_settings(entry["name"], settings)
        sigma = float(np.sqrt(_noise_power(opts) / 2))
        rows.append((folder, entry.get("ready", 1000), entry.get("stall", 0),
                     entry.get("drain", 20000), sigma, case.phase))
    write_plan(out / "plan.txt", rows)
    return rows


def bench_options(argv):
    """key=value arguments of a bench's gen.py, with the build's chains and streams."""
    opts = dict(chains="4", streams="4")
    for item in argv:
        key, _, value = item.partition("=")
        opts[key] = value
    return opts
