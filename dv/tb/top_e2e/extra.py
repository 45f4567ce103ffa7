#!/usr/bin/env python3
"""Long top-level scenarios outside CI, in both builds, with the latency table."""

import argparse
import concurrent.futures
import re
import sys
from pathlib import Path

import numpy as np

TB = Path(__file__).resolve().parent
ROOT = TB.parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

BUILDS = {
    "large": (["-GNUM_CHAINS=4", "-GNUM_STREAMS=4"], ["+chains=4", "+streams=4"]),
    "small": (["-GNUM_CHAINS=2", "-GNUM_STREAMS=2"], ["+chains=2", "+streams=2"]),
}
LIMIT_US = 20.0
LATENCY = re.compile(r"^latency (\S+) packet (\d+): (-?\d+) cycles", re.M)
RECORD = re.compile(r"^record \S*/(case\d+) packet (\d+): .* cause (\d+) .* sco (-?\d+) ", re.M)
SCO_PPM = 2 ** 24 * 1e-6


def fields_of(case_dir):
    """length, mcs, nss, sgi, narrow of the first packet of a case folder."""
    for line in (case_dir / "expect.txt").read_text().splitlines():
        if line.startswith("fields "):
            length, mcs, nss, sgi, _, _, narrow = (int(v) for v in line.split()[1:])
            return length, mcs, nss, sgi, narrow
    return None


def latency_table(name, case_dir):
    """One row per case folder of the plan; a folder without a figure did not decode in order."""
    log = case_dir / "log.txt"
    plan = case_dir / "plan.txt"
    if not log.exists() or not plan.exists():
        return []
    figures = {Path(folder).name: int(cycles)
               for folder, _, cycles in LATENCY.findall(log.read_text(errors="replace"))}
    rows = []
    for line in plan.read_text().splitlines():
        folder = line.split()[0]
        length, mcs, nss, sgi, narrow = fields_of(case_dir / folder)
        mode = (f"{name:30} {nss:>7} {'short' if sgi else 'long':>6} "
                f"{'narrow' if narrow else 'normal':>7} {length:>6} {mcs:>4}")
        if folder not in figures:
            rows.append(f"{mode} {'-':>7} {'-':>8} {'none':>5}")
            continue
        micro = figures[folder] / 60.0
        rows.append(f"{mode} {figures[folder]:>7} {micro:>8.2f} "
                    f"{'ok' if micro <= LIMIT_US else 'OVER':>5}")
    return rows


def expected_records(case_dir):
    """(cause, sco) of every packet block of a case folder's expect.txt, leaving out alternates."""
    records = []
    cause = None
    alternate = False
    for line in (case_dir / "expect.txt").read_text().splitlines():
        words = line.split()
        if words and words[0] in ("packet", "alternate"):
            alternate = words[0] == "alternate"
        elif words and words[0] == "result":
            cause = int(words[1])
        elif words and words[0] == "cfo" and not alternate:
            records.append((cause, int(words[3])))
    return records


def sco_table(name, case_dir, chains, streams):
    """Record SCO of model and design against the true offset, one row per stream count."""
    sys.path.insert(0, str(TB))
    import gen  # noqa: E402
    entries = gen.sco_study(chains, streams)
    log = (case_dir / "log.txt").read_text(errors="replace")
    design = {(folder, int(index)): (int(cause), int(sco))
              for folder, index, cause, sco in RECORD.findall(log)}
    errors = {}
    for index, entry in enumerate(entries):
        folder = f"case{index:02d}"
        settings = dict(item.split("=") for item in entry["settings"])
        truth = float(settings["sco"]) * SCO_PPM
        model = expected_records(case_dir / folder)
        got = design.get((folder, 0))
        if len(model) != 1 or model[0][0] != 0 or got is None or got[0] != 0:
            continue
        rows = errors.setdefault(int(settings["nss"]), ([], [], []))
        rows[0].append(truth / SCO_PPM)
        rows[1].append(model[0][1] / SCO_PPM)
        rows[2].append(got[1] / SCO_PPM)

    # Error against the truth, its mean and spread, the part of the truth that
    # the record recovers (least-squares slope), and design against model
    lines = [f"{name}: record SCO against the true offset in ppm, packets with cause 0 in both",
             f"{'streams':>7} {'packets':>7} {'model mean':>10} {'sd':>6} {'slope':>6} "
             f"{'design mean':>11} {'sd':>6} {'slope':>6} {'d-m mean':>8} {'sd':>6}"]
    for nss in sorted(errors):
        truth, model, got = (np.array(values) for values in errors[nss])
        figures = []
        for record in (model, got):
            error = record - truth
            figures += [error.mean(), error.std(ddof=1), truth @ record / (truth @ truth)]
        difference = got - model
        lines.append(f"{nss:>7} {truth.size:>7} {figures[0]:>10.2f} {figures[1]:>6.2f} "
                     f"{figures[2]:>6.2f} {figures[3]:>11.2f} {figures[4]:>6.2f} "
                     f"{figures[5]:>6.2f} {difference.mean():>8.2f} {difference.std(ddof=1):>6.2f}")
    return lines


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "extra"))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("scenario", nargs="+")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as case_pool:
        builds = {b: pool.submit(run_tests.build_tb, TB, compile_args, build)
                  for b, (compile_args, _) in BUILDS.items()}
        futures = []
        for scenario in args.scenario:
            for b, (compile_args, run_args) in BUILDS.items():
                name = f"{TB.name}.{scenario}_{b}"
                records = ["+records"] if scenario == "sco_study" else []
                futures.append(case_pool.submit(
                    run_tests.run_case, TB, name, compile_args,
                    [f"+scenario={scenario}"] + run_args + records, build, args.seed, builds[b]))
        results = [f.result() for f in futures]

    failed = 0
    table = []
    studies = []
    for name, ok, why, took in results:
        print(f"{'PASS' if ok else 'FAIL':5} {name} ({took:.0f} s) {why}".rstrip())
        failed += not ok
        if "latency" in name:
            table += latency_table(name, build / name)
        if "sco_study" in name:
            chains = 4 if name.endswith("_large") else 2
            studies += sco_table(name, build / name, chains, chains) + [""]
    if studies:
        print("\n" + "\n".join(studies).rstrip())
    if table:
        print(f"\n{'case':30} {'streams':>7} {'guard':>6} {'mode':>7} {'bytes':>6} {'mcs':>4} "
              f"{'cycles':>7} {'us':>8} {'limit':>5}")
        print("\n".join(table))
        print(f"limit {LIMIT_US:.0f} us (1,200 cycles at 60 MHz), from the last sample to the "
              "last payload byte")
    print(f"{len(results) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
