#!/usr/bin/env python3
"""Requirement target runs outside CI: detection at 3 dB, offset tolerance, implementation loss."""

import argparse
import concurrent.futures
import hashlib
import json
import math
import os
import re
import sys
from pathlib import Path

from scipy.stats import beta

TB = Path(__file__).resolve().parent
ROOT = TB.parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

BUILDS = {
    "large": (["-GNUM_CHAINS=4", "-GNUM_STREAMS=4"], ["+chains=4", "+streams=4"]),
    "small": (["-GNUM_CHAINS=2", "-GNUM_STREAMS=2"], ["+chains=2", "+streams=2"]),
}
CAUSE_NONE = 0
CASE_LINE = re.compile(r"^case \S+: (\d+) sent, (\d+) detected, (\d+) records, (\d+) false", re.M)

# Targets
DETECT_MIN = 0.99
OFFSET_LOSS_DB = 0.5
IMPL_LOSS_DB = 1.0
PER_POINT = 0.10


def chunks(total, size):
    first = 0
    while first < total:
        yield first, min(size, total - first)
        first += size


def passed_before(build, name):
    log = build / name / "log.txt"
    text = log.read_text(errors="replace") if log.exists() else ""
    return bool(re.search(r"^TEST PASSED", text, re.M)) and "TEST FAILED" not in text


def run_all(build, jobs, seed, runs, reuse=None):
    """Runs (name, build, run args) cases; returns {name: (ok, why, seconds)}.

    reuse "all" reads the logs of an earlier run instead, and "passed" runs
    only the cases without a passing log.
    """
    results = {}
    if reuse:
        for name, _, _ in runs:
            if passed_before(build, name) or reuse == "all":
                ok = passed_before(build, name)
                results[name] = (ok, "" if ok else "no passing log", 0.0)
        runs = [run for run in runs if run[0] not in results]
    if not runs:
        return results
    with concurrent.futures.ThreadPoolExecutor(jobs) as pool, \
            concurrent.futures.ThreadPoolExecutor(jobs) as case_pool:
        used = sorted({b for _, b, _ in runs})
        builds = {b: pool.submit(run_tests.build_tb, TB, BUILDS[b][0], build) for b in used}
        futures = [case_pool.submit(run_tests.run_case, TB, name, BUILDS[b][0],
                                    args + BUILDS[b][1], build, seed, builds[b])
                   for name, b, args in runs]
        for future in concurrent.futures.as_completed(futures):
            name, ok, why, took = future.result()
            results[name] = (ok, why, took)
            print(f"{'PASS' if ok else 'FAIL':5} {name} ({took:.0f} s) {why}".rstrip(), flush=True)
    return results


def read_got(case_dir):
    """Records per case folder: (cause, pay_crc_ok, packet index, payload hex)."""
    out = {}
    for got in sorted(case_dir.glob("case*/got.txt")):
        rows = []
        for line in got.read_text().splitlines():
            words = line.split()
            if not words or words[0] != "record":
                rows.append(None)
                continue
            word0 = int(words[1], 16)
            index = int(words[words.index("packet") + 1])
            at = words.index("bytes")
            payload = words[at + 2] if len(words) > at + 2 else ""
            rows.append(((word0 >> 16) & 0xF, (word0 >> 21) & 1, index, payload.lower()))
        out[got.parent.name] = rows
    return out


def decoded(case_dir):
    """(design, model, packets) decode counts of one case, or None if it cannot be evaluated."""
    sent_file = case_dir / "sent.json"
    if not sent_file.exists():
        return None
    sent = json.loads(sent_file.read_text())
    got = read_got(case_dir)
    design = model = packets = 0
    for entry in sent:
        if entry["folder"] not in got:
            return None
        records = [r for r in got[entry["folder"]] if r is not None]
        for index, packet in enumerate(entry["packets"]):
            packets += 1
            model += bool(packet["model"])
            design += any(cause == CAUSE_NONE and crc_ok and owner == index
                          and payload == packet["payload"]
                          for cause, crc_ok, owner, payload in records)
    return design, model, packets


def snr_at(points, per_target):
    """SNR at which PER first falls to per_target, interpolated on log PER; None if never."""
    for (snr_a, per_a, _), (snr_b, per_b, _) in zip(points, points[1:]):
        if per_a > per_target >= per_b:
            # Interpolate on log PER, or linearly when a point has no error
            if per_b == 0:
                return snr_a + (snr_b - snr_a) * (per_a - per_target) / per_a
            low_a = math.log10(per_a)
            low_b = math.log10(per_b)
            return snr_a + (snr_b - snr_a) * (low_a - math.log10(per_target)) / (low_a - low_b)
    return None


def floats(text):
    return [float(v) for v in text.split(",") if v]


def lower_bound(successes, trials, confidence=0.95):
    """One-sided Clopper-Pearson lower bound of a success probability."""
    if successes == 0:
        return 0.0
    return float(beta.ppf(1 - confidence, successes, trials - successes + 1))


# Detection at 3 dB

# Channels of the detection run: the target holds the SNR on every chain of every packet,
# and the Rayleigh run with the same mean SNR is given beside it as information
DETECT_CHANNELS = (("per_chain", True), ("multipath", False))


def detect(args, build):
    runs = []
    for b in args.builds:
        for link, _ in DETECT_CHANNELS:
            for first, count in chunks(args.packets, args.chunk or 50):
                runs.append((f"{TB.name}.detect_{b}_{link}_{first:04d}", (b, link),
                             ["+scenario=detect", f"+count={count}", f"+first={first}",
                              f"+snr={args.snr or '3'}", f"+channel={link}"]))
    results = run_all(build, args.jobs, args.seed, [(n, b, a) for n, (b, _), a in runs], args.reuse)

    failed = 0
    print(f"\n{'build':6} {'channel':9} {'packets':>7} {'detected':>8} {'fraction':>8} {'95% low':>8} "
          f"{'false':>5} {'model':>6} {'target':>6} {'state':>5}")
    for b in args.builds:
        for link, judged in DETECT_CHANNELS:
            sent = detected = false = 0
            model = []
            broken = False
            for name, key, _ in runs:
                if key != (b, link):
                    continue
                ok, why, _ = results[name]
                lines = CASE_LINE.findall((build / name / "log.txt").read_text(errors="replace"))
                if not ok or not lines:
                    broken = True
                for s, d, _, f in lines:
                    sent, detected, false = sent + int(s), detected + int(d), false + int(f)
                sent_file = build / name / "sent.json"
                if sent_file.exists():
                    model += [p["model"] for e in json.loads(sent_file.read_text()) for p in e["packets"]]
            fraction = detected / sent if sent else 0.0
            model_text = (f"{sum(model) / len(model):.3f}" if model and None not in model else "-")
            good = not broken and sent == args.packets and fraction >= DETECT_MIN
            if judged:
                failed += not good
                state = "ok" if good else "MISS"
            else:
                state = "info"
            print(f"{b:6} {link:9} {sent:>7} {detected:>8} {fraction:>8.3f} "
                  f"{lower_bound(detected, sent):>8.3f} {false:>5} {model_text:>6} {DETECT_MIN:>6.2f} "
                  f"{state:>5}" + ("  (a run failed, see its log)" if broken else ""))
    print(f"A packet counts as detected when a record of any cause has its detection from 16 "
          f"samples before the short training to the end of the long training. 'per_chain' "
          f"holds the SNR on every chain of every packet and is the target, 'multipath' has it "
          f"as the mean over Rayleigh fading. '95% low' is the one-sided Clopper-Pearson bound on "
          f"the detection probability, so 99% is shown with 95% confidence only from 299 packets "
          f"without a miss. 'model' is the fraction the floating-point receiver detects on the "
          f"same captures.")
    return failed


# PER runs shared by offsets and implementation loss

def per_runs(args, build, scenario, settings_list, snrs_of, chunk):
    """Runs every (build, setting, SNR) point and returns {key: [(snr, design, model, n)]}."""
    runs = []
    keys = {}
    for b in args.builds:
        for label, extra in settings_list:
            for snr in snrs_of(b):
                for first, count in chunks(args.packets, chunk):
                    name = f"{TB.name}.{scenario}_{b}_{label}_snr{snr:g}_{first:04d}"
                    runs.append((name, b, [f"+scenario={scenario}", f"+snr={snr:g}",
                                           f"+count={count}", f"+first={first}"] + extra))
                    keys.setdefault((b, label, snr), []).append(name)
    results = run_all(build, args.jobs, args.seed, runs, args.reuse)

    table = {}
    broken = []
    for (b, label, snr), names in keys.items():
        design = model = packets = 0
        for name in names:
            counts = decoded(build / name) if results[name][0] else None
            if counts is None:
                broken.append(name)
                continue
            design, model, packets = design + counts[0], model + counts[1], packets + counts[2]
        table.setdefault((b, label), []).append((snr, design, model, packets))
    return table, broken


def per_table(rows):
    for snr, design, model, packets in rows:
        if packets == 0:
            print(f"    {snr:6.1f} dB  no packet evaluated")
            continue
        print(f"    {snr:6.1f} dB  {packets:4} packets  PER design {1 - design / packets:5.2f}  "
              f"model {1 - model / packets:5.2f}")


def curve(rows, which):
    return [(snr, 1 - (design if which == "design" else model) / packets, packets)
            for snr, design, model, packets in rows if packets]


# Offset tolerance

OFFSET_CHANNELS = ("multipath", "los")
OFFSET_RESULTS = TB / "offsets_results.tsv"
OFFSET_FIELDS = ("build", "channel", "setting", "snr", "first", "count", "state", "errors", "sources")
OFFSET_TITLE = ("# Generated by make offsets (dv/tb/top_targets/extra.py). One row per simulation "
                "of count packets from packet first, appended as each simulation ends, with the "
                "digest of the sources it ran on.")
OFFSET_CHUNK = 4
# Short scan for each setting's 10% PER: SCAN_PACKETS per point, 2 dB steps from the start
# point until PER crosses 10%, then 1 dB between the two points that straddle it
SCAN_PACKETS = 8
SCAN_START = {"large": 1, "small": 6}
SCAN_STEP = 2
SCAN_ROUNDS = 10
# Full points placed 1 dB apart around the scan's crossing, one more while the full points
# do not straddle it
EXTEND_ROUNDS = 3


def source_digest():
    """Digest of everything a simulation depends on: RTL, checkers, harness, model, bench."""
    paths = [p for folder in ("rtl", "dv/chk", "dv/lib", "model/dvr_model")
             for p in sorted((ROOT / folder).iterdir()) if p.is_file() and p.suffix != ".pyc"]
    paths += [TB / "gen.py", TB / "tb_top_targets.sv", TB / "files.f"]
    digest = hashlib.sha256()
    for path in paths:
        digest.update(path.relative_to(ROOT).as_posix().encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()[:12]


class OffsetResults:
    """Rows of the results file for the current sources, keyed by (build, channel, setting, snr, first)."""

    def __init__(self, path, sources):
        self.path = path
        self.sources = sources
        self.rows = {}
        self.others = 0
        if not path.exists():
            path.write_text(OFFSET_TITLE + "\n" + "\t".join(OFFSET_FIELDS) + "\n")
        lines = path.read_text().splitlines()
        if not lines or not lines[0].startswith("# Generated by make offsets"):
            raise SystemExit(f"{path}: first line is not the generator line")
        for number, line in enumerate(lines[1:], 2):
            words = line.split("\t")
            if line.startswith("#") or words == list(OFFSET_FIELDS):
                continue
            try:
                build, link, setting, snr, first, count, state, errors, sources = words
                key = (build, link, setting, float(snr), int(first))
                value = (int(count), state, None if errors == "-" else int(errors))
                if state not in ("ok", "failed") or (state == "ok") != (value[2] is not None):
                    raise ValueError(state)
            except ValueError:
                raise SystemExit(f"{path}:{number}: cannot read '{line}'")
            if sources != self.sources:
                self.others += 1
                continue
            self.rows[key] = value

    def add(self, key, count, errors):
        build, link, setting, snr, first = key
        state = "failed" if errors is None else "ok"
        self.rows[key] = (count, state, errors)
        with open(self.path, "a") as out:
            out.write("\t".join([build, link, setting, f"{snr:g}", str(first), str(count), state,
                                 "-" if errors is None else str(errors), self.sources]) + "\n")
            out.flush()
            os.fsync(out.fileno())


class OffsetRunner:
    """Simulates the chunks of each point that the results lack, jobs at a time."""

    def __init__(self, args, build, results):
        self.args = args
        self.build = build
        self.results = results
        self.builds = {}
        self.build_pool = concurrent.futures.ThreadPoolExecutor(1)
        self.case_pool = concurrent.futures.ThreadPoolExecutor(args.jobs)
        self.failed = {}

    def point(self, b, link, setting, snr, packets):
        """(packets, errors) over the first packets of a point, or None while a chunk is missing or failed."""
        total = errors = 0
        for first, count in chunks(packets, OFFSET_CHUNK):
            row = self.results.rows.get((b, link, setting[0], snr, first))
            if row is None or row[0] != count or row[1] != "ok":
                return None
            total, errors = total + count, errors + row[2]
        return total, errors

    def run(self, points):
        """Runs every missing chunk of [(build, link, setting, snr, packets)], in the order given."""
        futures = {}
        for b, link, (label, cfo, sco), snr, packets in points:
            for first, count in chunks(packets, OFFSET_CHUNK):
                key = (b, link, label, snr, first)
                row = self.results.rows.get(key)
                if (row is not None and row[0] == count) or (key, count) in futures.values():
                    continue
                if self.args.reuse == "all":
                    continue
                if b not in self.builds:
                    self.builds[b] = self.build_pool.submit(run_tests.build_tb, TB, BUILDS[b][0],
                                                            self.build)
                name = f"{TB.name}.offsets_{b}_{link}_{label}_snr{snr:g}_{first:04d}"
                run_args = ["+scenario=offsets", f"+snr={snr:g}", f"+count={count}",
                            f"+first={first}", f"+cfo={cfo:g}", f"+sco={sco:g}",
                            f"+channel={link}", "+model=0"] + BUILDS[b][1]
                future = self.case_pool.submit(run_tests.run_case, TB, name, BUILDS[b][0], run_args,
                                               self.build, self.args.seed, self.builds[b])
                futures[future] = (key, count)
        for future in concurrent.futures.as_completed(futures):
            key, count = futures[future]
            name, ok, why, took = future.result()
            counts = decoded(self.build / name) if ok else None
            if counts is None or counts[2] != count:
                why = why or "packets not evaluated, see got.txt"
                self.failed[key] = f"{name}: {why}"
                self.results.add(key, count, None)
            else:
                self.results.add(key, count, count - counts[0])
            print(f"{'PASS' if key not in self.failed else 'FAIL':5} {name} ({took:.0f} s) "
                  f"{why if key in self.failed else ''}".rstrip(), flush=True)


def scan_next(points):
    """Next scan SNR from {snr: PER}, or None once two points 1 dB apart straddle 10% PER."""
    snrs = sorted(points)
    if points[snrs[0]] <= PER_POINT:
        return snrs[0] - SCAN_STEP
    if points[snrs[-1]] > PER_POINT:
        return snrs[-1] + SCAN_STEP
    for low, high in zip(snrs, snrs[1:]):
        if points[low] > PER_POINT >= points[high]:
            return None if high - low <= 1 else low + (high - low) // 2


def widen(runner, b, link, full, packets):
    """Adds a point below or above each full curve that does not straddle 10% PER."""
    grown = False
    for s, snrs in full.items():
        rows = [runner.point(b, link, s, snr, packets) for snr in snrs]
        if None in rows:
            continue
        if rows[0][1] <= PER_POINT * rows[0][0]:
            snrs.insert(0, snrs[0] - 1)
            grown = True
        elif rows[-1][1] > PER_POINT * rows[-1][0]:
            snrs.append(snrs[-1] + 1)
            grown = True
    return grown


def offsets(args, build):
    # Zero offsets and every combination of the two, on each channel asked for
    settings = [("zero", 0.0, 0.0)]
    for cfo in (200e3, -200e3):
        for sco in (40.0, -40.0):
            settings.append((f"cfo{cfo / 1e3:+.0f}k_sco{sco:+.0f}", cfo, sco))
    results = OffsetResults(Path(args.results), source_digest())
    runner = OffsetRunner(args, build, results)
    print(f"Offset results in {args.results}: {len(results.rows)} rows of sources "
          f"{results.sources}, {results.others} rows of other sources not used", flush=True)

    failed = 0
    for b in args.builds:
        for link in args.channels:
            failed += offsets_point_set(args, runner, b, link, settings)
    for (b, link, label, snr, first), (count, state, _) in sorted(results.rows.items()):
        if state == "failed":
            print(f"  failed: offsets_{b}_{link}_{label}_snr{snr:g}_{first:04d}, "
                  + runner.failed.get((b, link, label, snr, first), "in an earlier run"))
    return failed


def offsets_point_set(args, runner, b, link, settings):
    """Scan, full points and loss of one build on one channel; returns the misses."""
    # Scan rounds over every setting still searching
    scans = {s: {} for s in settings}
    scan_errors = {s: {} for s in settings}
    unfinished = {}
    centres = {}
    next_snr = {s: None if args.snr else float(SCAN_START[b]) for s in settings}
    for _ in range(SCAN_ROUNDS):
        wanted = [(b, link, s, next_snr[s], SCAN_PACKETS) for s in settings if s not in centres
                  and next_snr[s] is not None]
        if not wanted:
            break
        runner.run(wanted)
        for _, _, s, snr, _ in wanted:
            counts = runner.point(b, link, s, snr, SCAN_PACKETS)
            if counts is None:
                unfinished[s] = snr
                next_snr[s] = None
                continue
            scans[s][snr] = counts[1] / counts[0]
            scan_errors[s][snr] = counts
            next_snr[s] = scan_next(scans[s])
            if next_snr[s] is None:
                crossing = snr_at([(x, scans[s][x], 0) for x in sorted(scans[s])], PER_POINT)
                centres[s] = float(round(crossing))

    # Three full points around each scan crossing, one more while they do not straddle 10% PER,
    # zero offsets first because every loss needs them
    full = {s: [centres[s] - 1, centres[s], centres[s] + 1] for s in settings if s in centres}
    if args.snr:
        full = {s: floats(args.snr) for s in settings}
    for extension in range(EXTEND_ROUNDS + 1):
        runner.run([(b, link, s, snr, args.packets) for s in full for snr in full[s]])
        if args.snr or extension == EXTEND_ROUNDS or not widen(runner, b, link, full, args.packets):
            break

    # Loss against zero offsets on the same draws
    print(f"\nOffset tolerance, {b} build, {link}, 4,095-byte BPSK rate 1/2 packets, "
          f"{args.packets} per full point, scans of {SCAN_PACKETS}, SNR at {PER_POINT:.0%} PER "
          f"interpolated on log PER, packet n drawn with the same payload, channel and noise at "
          f"every offset")
    crossings = {}
    failed = 0
    for s in settings:
        label = s[0]
        print(f"  {label}")
        if scans[s]:
            print("    scan errors " + ", ".join(f"{scan_errors[s][x][1]} of {scan_errors[s][x][0]} at "
                                          f"{x:g} dB" for x in sorted(scans[s])))
        if s not in full:
            print(f"    scan point {unfinished[s]:g} dB not evaluated" if s in unfinished else
                  f"    the scan did not find {PER_POINT:.0%} PER in {SCAN_ROUNDS} points")
            failed += 1
            continue
        curve_rows = []
        for snr in full[s]:
            counts = runner.point(b, link, s, snr, args.packets)
            if counts is None:
                done = [runner.results.rows.get((b, link, s[0], snr, first))
                        for first, _ in chunks(args.packets, OFFSET_CHUNK)]
                done = [row for row in done if row and row[1] == "ok"]
                print(f"    {snr:6.1f} dB  not evaluated, {sum(r[0] for r in done)} of {args.packets} "
                      f"packets so far with {sum(r[2] for r in done)} errors")
                continue
            print(f"    {snr:6.1f} dB  {counts[0]:4} packets  {counts[1]:4} errors  "
                  f"PER {counts[1] / counts[0]:5.3f}")
            curve_rows.append((snr, counts[1] / counts[0], counts[0]))
        complete = len(curve_rows) == len(full[s])
        crossings[label] = snr_at(curve_rows, PER_POINT) if complete else None
        found = crossings[label]
        if label == "zero":
            print(f"    {PER_POINT:.0%} PER at {fmt(found)} dB")
            failed += found is None
            continue
        reference = crossings.get("zero")
        loss = None if found is None or reference is None else found - reference
        good = loss is not None and loss <= OFFSET_LOSS_DB
        failed += not good
        print(f"    {PER_POINT:.0%} PER at {fmt(found)} dB, loss against zero offsets {fmt(loss)} dB, "
              f"target {OFFSET_LOSS_DB} dB: {'ok' if good else 'MISS'}")
    return failed


def fmt(value):
    return "-" if value is None else f"{value:.2f}"


# Implementation loss

def impl_loss(args, build):
    # 2 dB steps around each build's 10% PER, placed from a 20-packet sweep of 21 to 42 dB
    snrs = {"large": "30,32,34,36,38,40", "small": "26,28,30,32,34,36"}
    table, broken = per_runs(args, build, "impl_loss", [("mcs7", [])],
                             lambda b: floats(args.snr or snrs[b]), args.chunk or 50)

    failed = len(broken)
    print(f"\nImplementation loss, 200-byte MCS 7 packets with all streams, 50 ns multipath, "
          f"CFO and SCO at -13.7 ppm of 5,320 MHz, {args.packets} packets per point")
    for b in args.builds:
        rows = table[(b, "mcs7")]
        print(f"  {b}")
        per_table(rows)
        design = snr_at(curve(rows, "design"), PER_POINT)
        model = snr_at(curve(rows, "model"), PER_POINT)
        loss = None if design is None or model is None else design - model
        good = loss is not None and loss <= IMPL_LOSS_DB
        failed += not good
        print(f"    SNR at {PER_POINT:.0%} PER: design {fmt(design)} dB, model {fmt(model)} dB, "
              f"loss {fmt(loss)} dB, target {IMPL_LOSS_DB} dB: {'ok' if good else 'MISS'}")
    for name in broken:
        print(f"  not evaluated: {name}")
    return failed


TARGETS = {"detect": (detect, 1000), "offsets": (offsets, 100), "impl_loss": (impl_loss, 400)}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "targets"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--packets", type=int, help="packets per build, or per point of a PER run")
    parser.add_argument("--chunk", type=int, help="packets per simulation")
    parser.add_argument("--snr", help="comma-separated SNR points in dB")
    parser.add_argument("--reuse", choices=["all", "passed"],
                        help="evaluate earlier logs without simulating (all), or simulate only "
                             "the cases without a passing log (passed)")
    parser.add_argument("--builds", nargs="+", default=list(BUILDS), choices=list(BUILDS))
    parser.add_argument("--channels", nargs="+", default=[OFFSET_CHANNELS[0]],
                        choices=list(OFFSET_CHANNELS), help="channels of the offsets run")
    parser.add_argument("--results", default=str(OFFSET_RESULTS),
                        help="results file of the offsets run, read and appended")
    parser.add_argument("target", choices=list(TARGETS))
    args = parser.parse_args()

    function, default_packets = TARGETS[args.target]
    args.packets = args.packets or default_packets
    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    failed = function(args, build)
    print(f"{args.target}: {'target met' if failed == 0 else f'{failed} missed or not evaluated'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
