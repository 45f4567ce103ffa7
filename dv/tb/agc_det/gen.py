#!/usr/bin/env python3
"""Stimulus and expected values for the AGC and detection bench, from the reference model."""

import sys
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


def codes(x, gain):
    scaled = FULL_SCALE * x * 10 ** ((gain - SEARCH_GAIN) / 20)
    def quantize(v):
        return np.clip(np.sign(v) * np.floor(np.abs(v) + 0.5), -FULL_SCALE, FULL_SCALE - 1)
    return quantize(scaled.real), quantize(scaled.imag)


def clips(x, gain):
    """A full-scale code on I or Q, which the unit counts as saturation."""
    rails = (-FULL_SCALE, FULL_SCALE - 1)
    return any(bool(np.isin(part, rails).any()) for part in codes(x, gain))


def expected_packet(capture, start):
    """Saturation steps, detection gain and RSSI for a packet whose STF starts at start."""
    stf = capture[:, start + phy.STF_PERIOD:start + phy.STF_LEN]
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
    kind, settings, seed = CASES[name]
    case = cases.build(kind, seed, settings + [f"n_rx={chains}"])
    capture = case.samples

    # Records the model receiver gives, one per detection
    if kind in ("stray_trigger", "tone", "noise") or name.startswith("tail"):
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
    for sent in packets:
        steps, target, rssi = expected_packet(capture, sent.start)
        end = sent.start + sent.info.n_samples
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
