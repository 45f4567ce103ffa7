#!/usr/bin/env python3
"""Records on the noise after packets against noise alone, with a short DET.PLATEAU, outside CI."""

import argparse
import concurrent.futures
import importlib.util
import json
import subprocess
import sys
from pathlib import Path

import numpy as np
from scipy.stats import binomtest, chi2

TB = Path(__file__).resolve().parent
ROOT = TB.parents[2]
sys.path.insert(0, str(ROOT / "dv"))
sys.path.insert(0, str(ROOT / "model"))
import run_tests  # noqa: E402
from dvr_model import cases, phy, rx, sync  # noqa: E402

# Packets of the DC scenarios, taken from the top-level generator
_spec = importlib.util.spec_from_file_location("top_e2e_gen", TB.parent / "top_e2e" / "gen.py")
e2e = importlib.util.module_from_spec(_spec)
_spec.loader.exec_module(e2e)

BUILDS = {
    "large": (["-GNUM_CHAINS=4", "-GNUM_STREAMS=4"], 4),
    "small": (["-GNUM_CHAINS=2", "-GNUM_STREAMS=2"], 2),
}
SAMPLES_PER_MS = 20000

# Packet kinds: decoded (good), header CRC failure (crc), MCS 8 and MCS 9 headers
# (mcs8, mcs), and a short training alone (stf), with the cause of the model's record
KINDS = ("good", "crc", "mcs8", "mcs", "stf")
KIND_CAUSE = dict(good=0, crc=2, mcs8=3, mcs=3, stf=1)
LEADS = tuple(range(3, 12))
NOISE_DBFS = e2e.DC_LEVEL - 40

# A record is the packet's own when detected from 16 samples before its short
# training to the end of its long training, as in the detection target
OWN_EARLY = 16
OWN_LATE = phy.STF_LEN + phy.LTF_LEN

# The model has no packet tail, so it qualifies the transient at the end of a body
# that nobody follows, where the receiver stays blind. Its records there are left out.
TAIL_BLIND = e2e.TAIL_BLIND
UNFOLLOWED = ("crc", "mcs8", "mcs")

# Samples within which a record of the design and one of the model count as the same
# event on the noise
MATCH = 64

# Edges of the time bins in ms, since the packet's end, or on noise alone since the
# end of the samples after the enable that a packet's own record would take
BINS = (0.0, 1.0, 3.0)
PACKET_SEED = 30001
NOISE_SEED = 40001
REDRAWS = 4


def registers(mask, plateau):
    """Cleared start, DET.PLATEAU, then the enable, written just before the wave plays."""
    det = e2e.DET_RESET & ~(0xFF << e2e.DET_PLATEAU_LSB) | plateau << e2e.DET_PLATEAU_LSB
    return [(cases.CTRL_ADDRESS, 0), (cases.CTRL_ADDRESS, e2e.ctrl_of(mask, 0)),
            (e2e.DET_ADDRESS, det), (cases.CTRL_ADDRESS, e2e.ctrl_of(mask))]


def model_results(samples, chains, mask, plateau):
    config = rx.RxConfig(n_chains=chains, n_streams=chains, chain_mask=mask,
                         acquisition=sync.SyncConfig(plateau=plateau))
    return rx.receive(samples, config)


def model_records(results):
    """(detection, cause, rssi of chain 0) of every record of the model."""
    return [(int(r.detected), int(r.cause), int(round(r.rssi[0]))) for r in results]


def packet_draw(kind, seed, lead, window, chains, mask, plateau):
    """A packet of kind with lead samples of noise before it and window samples after its
    end, and the model's records on it. The first seed of seed, seed + 500, ... whose
    packet the model gives its own record with the kind's cause is taken, and the noise
    after the packet plays no part in that choice."""
    for draw in range(REDRAWS):
        attempt = seed + 500 * draw
        if kind == "good":
            entry = e2e.dc_packet(attempt, None)
        else:
            entry = e2e.unfollowed_packet(kind, attempt, None, attempt + 1000)
        settings = entry["settings"] + [f"gap={window + lead}", f"mask={mask:#x}",
                                        f"n_rx={chains}", f"streams={chains}"]
        case = cases.build(entry["name"], attempt, settings)
        sent = case.sent[0]
        if kind == "stf":
            e2e.training_alone(NOISE_DBFS, attempt + 1000)(case, [])
            length = phy.STF_LEN
        else:
            length = sent.info.n_samples
        first = sent.start - lead
        samples = case.samples[:, first:sent.start + length + window]
        start, end = lead, lead + length
        results = model_results(samples, chains, mask, plateau)
        records = model_records(results)
        own = records[0] if records else None
        if own is None or not start - OWN_EARLY <= own[0] <= start + OWN_LATE \
                or own[1] != KIND_CAUSE[kind]:
            continue
        if kind == "good" and bytes(results[0].payload) != sent.info.payload:
            continue
        return samples, dict(kind=kind, seed=attempt, lead=lead, start=start, end=end,
                             samples=samples.shape[1], model=records)
    raise ValueError(f"no draw from seed {seed} gives the {kind} packet's own record")


def noise_draw(seed, duration, chains, mask, plateau):
    case = cases.build("noise", seed, [f"duration={duration}", f"level={e2e.DC_LEVEL}", "snr=40",
                                       f"mask={mask:#x}", f"n_rx={chains}", f"streams={chains}"])
    samples = case.samples
    return samples, dict(kind="noise", seed=seed, lead=0, start=0, end=OWN_LATE,
                         samples=samples.shape[1],
                         model=model_records(model_results(samples, chains, mask, plateau)))


def write_chunk(folder, draws, chains, mask, plateau):
    """Case folders, plan.txt and draws.json of one bench run."""
    folder.mkdir(parents=True, exist_ok=True)
    sigma = float(np.sqrt(10 ** (NOISE_DBFS / 10) / 2))
    rows = []
    summary = []
    for index, make in enumerate(draws):
        samples, info = make()
        name = f"case{index:03d}"
        path = folder / name
        path.mkdir(exist_ok=True)
        cases.write_wave(path / "wave.txt", samples)
        cases.write_config(path / "config.txt", registers(mask, plateau))
        packet = "" if info["kind"] == "noise" else f"packet {info['start']} {info['end'] - 1}\n"
        (path / "sent.txt").write_text(packet)
        rows.append((name, 1000, 0, 0, sigma, 0))
        summary.append(dict(info, folder=name))
    cases.write_plan(folder / "plan.txt", rows)
    (folder / "draws.json").write_text(json.dumps(summary, indent=1) + "\n")


def chunk_draws(args, chains):
    """(name, [draw makers]) of every bench run of one build."""
    runs = []
    packets = [(KINDS[i % len(KINDS)], LEADS[i // len(KINDS) % len(LEADS)], PACKET_SEED + i)
               for i in range(args.first, args.first + args.draws)]
    for at in range(0, len(packets), args.chunk):
        makers = [lambda k=k, s=s, lead=lead: packet_draw(k, s, lead, args.window, chains,
                                                          args.mask, args.plateau)
                  for k, lead, s in packets[at:at + args.chunk]]
        runs.append((f"after_{args.first + at:04d}", makers))
    seeds = [NOISE_SEED + i for i in range(args.first, args.first + args.noise_cases)]
    for at in range(0, len(seeds), args.chunk):
        makers = [lambda s=s: noise_draw(s, args.noise_samples, chains, args.mask, args.plateau)
                  for s in seeds[at:at + args.chunk]]
        runs.append((f"noise_{args.first + at:04d}", makers))
    return runs


def interleaved(runs):
    after = [run for run in runs if run[0].startswith("after")]
    alone = [run for run in runs if not run[0].startswith("after")]
    out = []
    while after or alone:
        out += after[:1] + alone[:1]
        after, alone = after[1:], alone[1:]
    return out


def passed(folder):
    log = folder / "log.txt"
    text = log.read_text(errors="replace") if log.exists() else ""
    return "TEST PASSED" in text and "TEST FAILED" not in text


def run_bench(name, sim, folder, seed, reuse):
    log = folder / "log.txt"
    if reuse and passed(folder):
        return name, True, "earlier log"
    cmd = [str(sim), f"+outdir={folder}", "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    with open(log, "w") as out:
        out.write("$ " + " ".join(cmd) + "\n")
        out.flush()
        proc = subprocess.run(cmd, cwd=folder, stdout=out, stderr=subprocess.STDOUT)
    ok = proc.returncode == 0 and passed(folder)
    return name, ok, "" if ok else "see log.txt"


def read_got(path):
    """(detection sample, cause, rssi of chain 0, gain) of every record of one case."""
    rows = []
    for line in path.read_text().splitlines():
        words = line.split()
        if not words or words[0] != "record":
            continue
        w = [int(v, 16) for v in words[1:9]]
        rssi = w[4] & 0xFF
        rows.append((int(words[words.index("det") + 1]), w[0] >> 16 & 0xF,
                     rssi - 256 if rssi > 127 else rssi, w[7] >> 24 & 0x7F))
    return rows


def classify(info, records, model):
    """Splits one case's records: the packet's own, on its body (or, on noise alone, in the
    samples that an own record would take), at the end of an unfollowed body in the model,
    on the noise with the samples since the packet's end, and outside the wave."""
    out = dict(own=[], body=[], tail=[], noise=[], outside=[])
    start, end, total = info["start"], info["end"], info["samples"]
    for record in records:
        at = record[0]
        if at < 0 or at >= total:
            out["outside"].append(record)
        elif info["kind"] != "noise" and not out["own"] and not out["body"] \
                and start - OWN_EARLY <= at <= start + OWN_LATE:
            out["own"].append(record)
        elif at < end:
            out["body"].append(record)
        elif model and info["kind"] in UNFOLLOWED and at < end + TAIL_BLIND:
            out["tail"].append(record)
        else:
            out["noise"].append((at - end,) + tuple(record))
    return out


def poisson_interval(count, exposure_ms, confidence=0.95):
    """Exact (Garwood) interval of a rate per ms."""
    tail = (1 - confidence) / 2
    low = chi2.ppf(tail, 2 * count) / 2 if count else 0.0
    high = chi2.ppf(1 - tail, 2 * count + 2) / 2
    return low / exposure_ms, high / exposure_ms


def compare(count_a, time_a, count_b, time_b):
    """Two-sided exact test of equal Poisson rates, conditional on the total count, and the
    95% interval of the rate ratio a / b."""
    total = count_a + count_b
    if total == 0:
        return 1.0, (0.0, float("inf"))
    share = time_a / (time_a + time_b)
    test = binomtest(count_a, total, share)
    low, high = test.proportion_ci(0.95, method="exact")
    scale = time_b / time_a
    ratio_low = low / (1 - low) * scale if low < 1 else float("inf")
    ratio_high = high / (1 - high) * scale if high < 1 else float("inf")
    return test.pvalue, (ratio_low, ratio_high)


def bin_of(samples):
    ms = samples / SAMPLES_PER_MS
    return max(i for i, edge in enumerate(BINS) if ms >= edge)


def bin_names(longest_ms):
    edges = list(BINS) + [longest_ms]
    return [f"{a:g}-{b:g} ms" for a, b in zip(edges, edges[1:])]


def exposure(info, window_bins):
    """ms of noise per bin of one case."""
    noise = info["samples"] - info["end"]
    out = []
    edges = [int(e * SAMPLES_PER_MS) for e in BINS] + [noise]
    for a, b in zip(edges, edges[1:]):
        out.append(max(0, min(b, noise) - a) / SAMPLES_PER_MS)
    return out[:window_bins]


def tally(build_dir, runs, cause):
    """Counts and exposure per side (after, noise) and bin, for the design and the model."""
    figures = {}
    listing = []
    for name, _ in runs:
        folder = build_dir / name
        side = name.split("_")[0]
        if not passed(folder):
            continue
        for info in json.loads((folder / "draws.json").read_text()):
            got = read_got(folder / info["folder"] / "got.txt")
            times = exposure(info, len(BINS))
            parts_of = {source: classify(info, [tuple(r) for r in records], source == "model")
                        for source, records in (("design", got), ("model", info["model"]))}
            for source, parts in parts_of.items():
                other_side = parts_of["model" if source == "design" else "design"]["noise"]
                entry = figures.setdefault((side, source), dict(
                    counts=[0] * len(BINS), other=[0] * len(BINS), ms=[0.0] * len(BINS),
                    outside=0, body=0, tail=0, own_missing=0, kinds={}, matched=0))
                entry["ms"] = [a + b for a, b in zip(entry["ms"], times)]
                entry["outside"] += len(parts["outside"])
                entry["body"] += len(parts["body"])
                entry["tail"] += len(parts["tail"])
                entry["own_missing"] += side == "after" and not parts["own"]
                kind = entry["kinds"].setdefault(info["kind"], [0, 0.0, 0])
                kind[1] += sum(times)
                kind[2] += 1
                for since, at, record_cause, rssi, *rest in parts["noise"]:
                    key = "counts" if record_cause == cause else "other"
                    entry[key][bin_of(since)] += 1
                    kind[0] += record_cause == cause
                    near = [other[1] - at for other in other_side if abs(other[1] - at) <= MATCH]
                    entry["matched"] += bool(near) and record_cause == cause
                    listing.append(dict(side=side, source=source, run=name,
                                        folder=info["folder"], kind=info["kind"],
                                        seed=info["seed"], lead=info["lead"], since=since,
                                        detection=at, cause=record_cause, rssi=rssi,
                                        gain=rest[0] if rest else None,
                                        near=near[0] if near else None))
                for record in parts["body"]:
                    listing.append(dict(side=side, source=source, run=name,
                                        folder=info["folder"], kind=info["kind"],
                                        seed=info["seed"], lead=info["lead"], since=None,
                                        detection=record[0], cause=record[1], rssi=record[2],
                                        gain=record[3] if len(record) > 3 else None,
                                        body=True))
    return figures, listing


def report(build_name, figures, listing, cause, longest_ms):
    names = bin_names(longest_ms)
    lines = [f"{build_name} build: cause-{cause} records on noise, per ms with exact 95% "
             f"intervals (after: since the packet's end, noise alone: since {OWN_LATE} samples "
             f"after the enable)"]
    lines.append(f"{'source':7} {'window':11} {'after':>6} {'ms':>7} {'rate':>6} "
                 f"{'95% interval':>14} {'noise':>6} {'ms':>7} {'rate':>6} {'95% interval':>14} "
                 f"{'p':>6} {'ratio 95%':>14}")
    for source in ("design", "model"):
        after = figures.get(("after", source))
        alone = figures.get(("noise", source))
        if after is None or alone is None:
            continue
        rows = [(n, after["counts"][i], after["ms"][i], alone["counts"][i], alone["ms"][i])
                for i, n in enumerate(names)]
        rows.append(("all", sum(after["counts"]), sum(after["ms"]), sum(alone["counts"]),
                     sum(alone["ms"])))
        for window, count_a, ms_a, count_b, ms_b in rows:
            if ms_a <= 0 or ms_b <= 0:
                continue
            low_a, high_a = poisson_interval(count_a, ms_a)
            low_b, high_b = poisson_interval(count_b, ms_b)
            p, (r_low, r_high) = compare(count_a, ms_a, count_b, ms_b)
            lines.append(f"{source:7} {window:11} {count_a:>6} {ms_a:>7.1f} {count_a / ms_a:>6.3f} "
                         f"{low_a:>6.3f}-{high_a:<7.3f} {count_b:>6} {ms_b:>7.1f} "
                         f"{count_b / ms_b:>6.3f} {low_b:>6.3f}-{high_b:<7.3f} {p:>6.3f} "
                         f"{r_low:>6.2f}-{r_high:<7.2f}")
        lines.append(f"{source:7} other causes on noise: after {sum(after['other'])}, noise "
                     f"{sum(alone['other'])}. Records on a body after its own: "
                     f"{after['body']}, at the start of noise alone: {alone['body']}. "
                     f"Model records at an unfollowed body's end, left out: {after['tail']}. "
                     f"Packets without their own record: {after['own_missing']}. Outside the "
                     f"waves: after {after['outside']}, noise {alone['outside']}")
        lines.append(f"{source:7} cause-{cause} records on noise with a record of the "
                     f"{'model' if source == 'design' else 'design'} within {MATCH} samples: "
                     f"after {after['matched']} of {sum(after['counts'])}, noise "
                     f"{alone['matched']} of {sum(alone['counts'])}")
        by_kind = ", ".join(f"{k} {v[0]} in {v[1]:.0f} ms ({v[2]} draws)"
                            for k, v in sorted(after["kinds"].items()))
        lines.append(f"{source:7} after, by kind: {by_kind}")
    lines.append("")
    lines.append(f"{build_name} build: records on noise (us since the packet's end, or on "
                 f"noise alone since the enable) and on bodies")
    lines.append(f"{'source':7} {'run':11} {'case':7} {'kind':5} {'seed':>6} {'lead':>4} "
                 f"{'where':>9} {'us':>8} {'cause':>5} {'rssi':>5} {'gain':>4} {'other':>5}")
    for item in sorted(listing, key=lambda r: (r["side"], r["source"], r["run"], r["folder"],
                                               r["detection"])):
        where = "body" if item.get("body") else "noise"
        since = item["detection"] if item["side"] == "noise" else item["since"]
        micro = "-" if since is None else f"{since / 20:.1f}"
        lines.append(f"{item['source']:7} {item['run']:11} {item['folder']:7} {item['kind']:5} "
                     f"{item['seed']:>6} {item['lead']:>4} {where:>9} {micro:>8} "
                     f"{item['cause']:>5} {item['rssi']:>5} "
                     f"{'-' if item['gain'] is None else item['gain']:>4} "
                     f"{'-' if item.get('near') is None else item['near']:>5}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default=str(ROOT / "build" / "noise_rates"),
                        help="bench binaries and logs")
    parser.add_argument("--cases", default=str(ROOT / "build" / "noise_rates" / "cases"),
                        help="captures written for the bench")
    parser.add_argument("--builds", nargs="+", default=list(BUILDS), choices=list(BUILDS))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--draws", type=int, default=90, help="packets, over every kind and lead")
    parser.add_argument("--first", type=int, default=0, help="index of the first draw")
    parser.add_argument("--window", type=int, default=100000,
                        help="samples of noise after each packet")
    parser.add_argument("--noise-cases", type=int, default=60)
    parser.add_argument("--noise-samples", type=int, default=100000)
    parser.add_argument("--chunk", type=int, default=5, help="cases per bench run")
    parser.add_argument("--plateau", type=int, default=e2e.SHORT_PLATEAU)
    parser.add_argument("--mask", type=lambda text: int(text, 0), default=0x1)
    parser.add_argument("--cause", type=int, default=cases.CAUSE_ACQ_TIMEOUT)
    parser.add_argument("--reuse", action="store_true",
                        help="keep the captures and passing logs of an earlier run")
    parser.add_argument("--built", action="store_true",
                        help="run the bench binaries already in --build")
    parser.add_argument("--report-only", action="store_true")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    captures = Path(args.cases).resolve()
    plans = {b: chunk_draws(args, BUILDS[b][1]) for b in args.builds}
    results = []
    if not args.report_only:
        with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
            def compiled(b):
                sim = build / "obj" / run_tests.build_key(TB, BUILDS[b][0]) / "sim"
                return args.built and sim.exists() or run_tests.build_tb(TB, BUILDS[b][0],
                                                                         build, False, 2)

            binaries = {b: pool.submit(compiled, b) for b in args.builds}

            def job(b, name, makers):
                folder = captures / b / name
                if not (args.reuse and (folder / "draws.json").exists()):
                    write_chunk(folder, makers, BUILDS[b][1], args.mask, args.plateau)
                if not binaries[b].result():
                    return f"{b}/{name}", False, "build failed"
                sim = build / "obj" / run_tests.build_key(TB, BUILDS[b][0]) / "sim"
                return run_bench(f"{b}/{name}", sim, folder, args.seed, args.reuse)

            # Both builds and both sides advance together, so that a run cut short
            # still compares them
            order = sorted(((index, b, name, makers)
                            for b in args.builds
                            for index, (name, makers) in enumerate(interleaved(plans[b]))),
                           key=lambda row: row[0])
            futures = [pool.submit(job, b, name, makers) for _, b, name, makers in order]
            for future in concurrent.futures.as_completed(futures):
                name, ok, why = future.result()
                results.append((name, ok))
                print(f"{'PASS' if ok else 'FAIL':5} {name} {why}".rstrip(), flush=True)

    longest = max(args.window, args.noise_samples) / SAMPLES_PER_MS
    missing = []
    for b in args.builds:
        missing += [f"{b}/{name}" for name, _ in plans[b] if not passed(captures / b / name)]
        figures, listing = tally(captures / b, plans[b], args.cause)
        print("\n" + "\n".join(report(b, figures, listing, args.cause, longest)))
    if missing:
        print(f"\nleft out for lack of a passing log: {' '.join(missing)}")
    print(f"\nDET.PLATEAU {args.plateau}, CTRL.CHAIN_MASK {args.mask:#x}, noise at "
          f"{NOISE_DBFS} dBFS. p is the two-sided exact test of equal rates given the total "
          f"count, and the ratio is after over noise alone.")
    return 1 if missing else 0


if __name__ == "__main__":
    sys.exit(main())
