#!/usr/bin/env python3
"""Stimulus and expected values for the AGC and detection bench, from the reference model."""

import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "model"))
from dvr_model import cases, phy, sync  # noqa: E402

FULL_SCALE = 2048
SEARCH_GAIN = 64
SAT_STEP = 20
TARGET = 20
TIMEOUT = sync.SyncConfig().window

# name: model case, settings, seed
CASES = {
    "weak": ("single", ["level=-60", "snr=30"], 11),
    "strong": ("single", ["level=0", "snr=30"], 12),
    "saturate": ("single", ["level=30", "snr=50"], 13),
    "mp10": ("burst", ["snr=10", "count=4", "cfo=80000"], 21),
    "mp30": ("burst", ["snr=30", "count=4", "cfo=-120000"], 22),
    "noise": ("noise", ["duration=100000"], 31),
    "stray": ("stray_trigger", [], 41),
    "stray_late": ("stray_trigger", ["snr=10", "left=60"], 42),
    "tone": ("tone", [], 51),
    "preempt": ("preempt", [], 61),
    "tail": ("single", ["mcs=7", "length=600", "snr=50", "level=-22"], 2),
    "tail_early": ("single", ["mcs=7", "length=600", "snr=50", "level=-22"], 2),
    "interferer": ("burst", ["count=0", "gap=20000", "level=10", "snr=30", "interferer_inr=14",
                             "interferer_freq=1e6"], 71),
    "lost": ("burst", ["count=2", "gap=3000", "mcs=0", "length=400", "snr=30"], 81),
    "tail_body": ("burst", ["count=1", "gap=3000", "mcs=0", "length=400", "snr=30"], 81),
    "enable_body": ("burst", ["count=1", "gap=3000", "mcs=0", "length=400", "snr=30"], 81),
    "mask_body": ("burst", ["count=1", "gap=3000", "mcs=0", "length=400", "snr=30"], 81),
    "narrow_body": ("burst", ["count=1", "gap=3000", "mcs=0", "length=400", "snr=30"], 81),
    "noise_tail": ("noise", ["duration=6000"], 32),
    "leave": ("burst", ["count=4", "gap=2000", "mcs=0", "length=100", "snr=30"], 101),
}

# Packets whose detection finds no record space. Packet control withholds room
# from the start of the capture until this many sets after the packet ends.
WITHHELD = {"lost": (0, 200)}

# A continuous interferer that clips at the search gain must hold one gain
# near the law's value for its power, changing it only a few times
HOLD_TOLERANCE = 3
HOLD_CHANGES = 6

# Sets after the start of the packet at which packet control closes it early
EARLY_CLOSE = {"tail_early": 400, "tail_body": 400}

# Restarts of the search in the body of the packet: the kind and the sets
# after the packet's start
RESTART = {"enable_body": ("enable", 2000), "mask_body": ("mask", 2000),
           "narrow_body": ("narrow", 2000)}

# Set at which DET.THRESHOLD is written to 0 until the next detection, so that
# the noise itself qualifies a plateau
FORCE = {"noise_tail": 2000}

# Trains of packets whose acquisition times out while the body goes on, the
# DET.PLATEAU the bench writes for them, and their seeds. Without drops, a fresh packet
# stands alone on noise for every offset. With drops, one packet is sent again
# and again, each time followed offset samples after its end by the same short
# packet drop dB weaker, one pair for every drop and offset.
#
# In tail_meet the weak packet overlaps the end of the body. Its sets count as
# quiet, being more than 3 dB under the locked level, and its plateau qualifies
# about when the tail has seen 32 quiet sets. The exact set moves with the drop
# and the offset, but not steadily, so the pairs sweep both to make an exact
# meet likely. The end of the body keeps the search blind for 48 sets, and the
# weak packets are taken late in their short training.
#
# In tail_transient a plateau of 16 sets is short enough for the products of
# noise against the body's last sets to qualify one. tail_dip is the same with
# a fade in every body, dip giving its length, the samples from its end to the
# body's end and its depth in dB. The fade makes the search blind as if the
# body had ended, and the real end comes 38 samples later.
TRAINS = {
    "tail_meet": dict(drops=(4.5, 5.0, 5.5, 6.0, 6.5, 7.0), offsets=range(-19, -7),
                      plateau=32, seed=91),
    "tail_transient": dict(drops=(), offsets=range(6), plateau=16, seed=91),
    "tail_dip": dict(drops=(), offsets=range(6), plateau=16, seed=91, dip=(24, 38, 20)),
}
TRAIN_SETTINGS = ["mcs=0", "length=100", "level=-30", "snr=30", "channel=flat"]
TRAIN_GAP = 400
TRAIN_REST = 1500


def codes(x, gain):
    scaled = FULL_SCALE * x * 10 ** ((gain - SEARCH_GAIN) / 20)
    def quantize(v):
        return np.clip(np.sign(v) * np.floor(np.abs(v) + 0.5), -FULL_SCALE, FULL_SCALE - 1)
    return quantize(scaled.real), quantize(scaled.imag)


def clips(x, gain):
    """A full-scale code on I or Q, which the unit counts as saturation."""
    rails = (-FULL_SCALE, FULL_SCALE - 1)
    return any(bool(np.isin(part, rails).any()) for part in codes(x, gain))


def expected_packet(capture, start, first=0):
    """Saturation steps, detection gain and RSSI for a packet whose STF starts at start.

    Only the samples from first on count, so that a packet overlapping the end of
    the one before it is measured on its own.
    """
    stf = capture[:, max(start + phy.STF_PERIOD, first):start + phy.STF_LEN]
    steps = []
    gain = SEARCH_GAIN
    while clips(stf, gain) and gain > 0:
        gain = max(gain - SAT_STEP, 0)
        steps.append(gain)
    power = np.mean(np.abs(stf) ** 2, axis=1)
    strongest = 10 * np.log10(np.max(power)) + (gain - SEARCH_GAIN)
    target = int(np.clip(gain + np.round(-TARGET - strongest), 0, 127))
    rssi = [int(np.clip(np.round(10 * np.log10(p)), -127, 127)) for p in power]
    return steps, target, rssi


def timeout_train(name, chains):
    """Capture of a train, and the indices of the packets whose acquisition times out."""
    train = TRAINS[name]
    opts = cases.parse_settings("burst", TRAIN_SETTINGS + [f"n_rx={chains}"])
    rng = np.random.default_rng(train["seed"])
    if train["drops"]:
        body, sent, link = cases._packet(opts, rng)
        weak, weak_sent, _ = cases._packet(dict(opts, length=20), rng, link=link)
        pairs = [(drop, offset) for drop in train["drops"] for offset in train["offsets"]]
    else:
        pairs = [(None, offset) for offset in train["offsets"]]
    parts = []
    expire = []
    start = TRAIN_GAP
    for drop, offset in pairs:
        if drop is None:
            body, sent, _ = cases._packet(opts, rng)
        if "dip" in train:
            length, before, depth = train["dip"]
            end = body.shape[1] - before
            body = body.copy()
            body[:, end - length:end] *= 10 ** (-depth / 20)
        expire.append(len(parts))
        parts.append((body, replace(sent), start))
        start += body.shape[1]
        if drop is not None:
            start += offset
            parts.append((weak * 10 ** (-drop / 20), replace(weak_sent), start))
            start += weak.shape[1]
        start += TRAIN_REST
    capture = cases._assemble(opts, rng, parts, start)
    return cases._finish(opts, capture, [p[1] for p in parts]), expire


def long_plateaus(capture):
    cfg = sync.SyncConfig()
    metric, _ = sync.delay_correlation(capture, cfg.corr_length)
    power = sync.moving_power(capture, cfg.corr_length)
    return sum(1 for p in sync.plateaus(metric, power, cfg) if p.stop - p.start + 1 > phy.STF_LEN)


def main(argv):
    out = Path(argv[1])
    options = dict(arg.split("=", 1) for arg in argv[2:] if "=" in arg)
    name = options.get("case", "mp10")
    chains = int(options.get("chains", "4"))
    expire = []
    if name in TRAINS:
        kind, settings = "burst", TRAIN_SETTINGS
        case, expire = timeout_train(name, chains)
    else:
        kind, settings, seed = CASES[name]
        case = cases.build(kind, seed, settings + [f"n_rx={chains}"])
    capture = case.samples

    # Records the model receiver gives, one per detection
    if name in TRAINS:
        detections = len(case.sent)
    elif kind in ("stray_trigger", "tone", "noise") or name.startswith("tail"):
        detections = len(cases.expected_from_receiver(case))
    else:
        detections = len(case.sent)
    if name in FORCE:
        detections += 1
    lost = 1 if name in WITHHELD else 0
    detections -= lost

    packets = [sent for sent in case.sent if sent.info is not None]
    # Level tolerance in dB: a 32-set power estimate spreads by about 0.8 dB at 3 dB SNR
    snr = float(dict(item.split("=") for item in settings).get("snr", cases.EXTRA.get(kind, {}).get(
        "snr", cases.COMMON["snr"])))
    tolerance = 1 if snr >= 10 else 2

    lines = [f"chains {chains}", f"timeout {TIMEOUT}", f"tolerance {tolerance}",
             f"detections {detections}", f"long {long_plateaus(capture)}", f"lost {lost}",
             f"packets {len(packets)}"]
    first = 0
    for sent in packets:
        steps, target, rssi = expected_packet(capture, sent.start, first if name in TRAINS else 0)
        end = sent.start + sent.info.n_samples
        first = end
        rssi += [-128] * (4 - len(rssi))
        lines.append(f"packet {sent.start} {end} {target} " + " ".join(str(v) for v in rssi))
        lines.append(f"steps {len(steps)}")
        lines += [f"step {value}" for value in steps]

    if name in WITHHELD:
        index, after = WITHHELD[name]
        withheld = packets[index]
        lines.append(f"withhold {index} {withheld.start + withheld.info.n_samples + after}")
    if name in EARLY_CLOSE:
        lines.append(f"close {packets[0].start + EARLY_CLOSE[name]}")
    if name in RESTART:
        kind, after = RESTART[name]
        lines.append(f"restart {kind} {packets[0].start + after}")
    if name in FORCE:
        lines.append(f"force {FORCE[name]}")
    lines += [f"expire {index}" for index in expire]
    lines += [f"late {index + 1}" for index in expire if name in TRAINS and TRAINS[name]["drops"]]
    if name in TRAINS:
        lines.append(f"plateau {TRAINS[name]['plateau']}")
    if name == "interferer":
        strongest = 10 * np.log10(np.max(np.mean(np.abs(capture) ** 2, axis=1)))
        hold = int(min(np.clip(SEARCH_GAIN + np.round(-TARGET - strongest), 0, 127), SEARCH_GAIN))
        lines.append(f"hold {hold} {HOLD_TOLERANCE} {HOLD_CHANGES}")

    out.mkdir(parents=True, exist_ok=True)
    (out / "expect.txt").write_text("\n".join(lines) + "\n")
    cases.write_wave(out / "wave.txt", capture)
    print(f"{name}: {capture.shape[1]} samples, {len(packets)} packets, {detections} detections expected")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
