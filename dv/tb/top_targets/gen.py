#!/usr/bin/env python3
"""Captures of the target runs, with what was sent and whether the model decodes it."""

import json
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "model"))
from dvr_model import cases, channel  # noqa: E402

# Offsets of the implementation-loss runs: -13.7 ppm of a 5,320 MHz carrier
CARRIER_HZ = 5320e6
IMPL_PPM = -13.7


def noise_only(opts):
    return [("noise", int(opts.get("seed", 1)), [f"duration={int(opts.get('duration', 200000))}"])]


def detect(opts):
    # Short 1-stream packets, each on its own channel draw. The per_chain draw holds the SNR
    # on every chain of every packet, multipath gives it as the mean over Rayleigh fading.
    snr = float(opts.get("snr", 3.0))
    link = opts.get("channel", "per_chain")
    return [("single", 5000 + index, ["mcs=0", "length=40", f"snr={snr}", f"channel={link}"])
            for index in packet_range(opts)]


def offsets(opts):
    # The same seed with and without offsets draws the same payload, channel and noise
    snr = float(opts["snr"])
    settings = ["mcs=0", "length=4095", f"snr={snr}", f"cfo={float(opts.get('cfo', 0))}",
                f"sco={float(opts.get('sco', 0))}", f"channel={opts.get('channel', 'multipath')}",
                "paired=1"]
    return [("single", 7000 + index, settings) for index in packet_range(opts)]


def impl_loss(opts):
    streams = int(opts["streams"])
    snr = float(opts["snr"])
    cfo = IMPL_PPM * 1e-6 * CARRIER_HZ
    settings = ["mcs=7", "length=200", f"nss={streams}", f"snr={snr}", f"cfo={cfo}",
                f"sco={IMPL_PPM}"]
    return [("single", 9000 + index, settings) for index in packet_range(opts)]


def packet_range(opts):
    first = int(opts.get("first", 0))
    return range(first, first + int(opts.get("count", 20)))


SCENARIOS = {
    "false_alarm": noise_only,
    "detect": detect,
    "offsets": offsets,
    "impl_loss": impl_loss,
}


def model_verdict(case, sent, scenario):
    """Whether the floating-point receiver detects the packet (detect) or decodes it (PER runs).

    The model's records carry the start of the packet whose short training they were detected in.
    """
    for record in cases.expected_from_receiver(case):
        if record.start != sent.start:
            continue
        if scenario == "detect" or (record.result[0] == cases.CAUSE_NONE
                                    and record.payload == sent.info.payload):
            return True
    return False


def main():
    out = Path(sys.argv[1])
    opts = cases.bench_options(sys.argv[2:])
    chains, streams = int(opts["chains"]), int(opts["streams"])
    name = opts.get("scenario")
    if name not in SCENARIOS:
        raise SystemExit(f"unknown scenario {name}; scenarios: {', '.join(SCENARIOS)}")
    with_model = opts.get("model", "1") != "0" and name != "false_alarm"

    rows = []
    summary = []
    for index, (case_name, seed, settings) in enumerate(SCENARIOS[name](opts)):
        settings = settings + [f"n_rx={chains}", f"streams={streams}"]
        case = cases.build(case_name, seed, settings)
        folder = f"case{index:03d}"
        path = out / folder
        path.mkdir(parents=True, exist_ok=True)
        cases.write_wave(path / "wave.txt", case.samples)
        cases.write_config(path / "config.txt", case.registers)

        # Starts and last samples for the bench, payloads and the model's verdict for the scripts
        packets = []
        lines = []
        for sent in case.sent:
            last = sent.start + sent.info.n_samples - 1
            verdict = model_verdict(case, sent, name) if with_model else None
            lines.append(f"packet {sent.start} {last}")
            packets.append(dict(start=sent.start, last=last, payload=sent.info.payload.hex(),
                                model=verdict))
        (path / "sent.txt").write_text("".join(line + "\n" for line in lines))
        summary.append(dict(folder=folder, seed=seed, settings=settings, packets=packets))

        opts_of_case = cases.parse_settings(case_name, settings)
        noise = channel.db_to_power(opts_of_case["level"] - opts_of_case["snr"])
        sigma = float(np.sqrt(noise / 2))
        rows.append((folder, 1000, 0, 0, sigma, case.phase))
    cases.write_plan(out / "plan.txt", rows)
    (out / "sent.json").write_text(json.dumps(summary, indent=1) + "\n")


if __name__ == "__main__":
    main()
