#!/usr/bin/env python3
"""Long top-level scenarios outside CI, in both builds, with the latency table."""

import argparse
import concurrent.futures
import re
import sys
from pathlib import Path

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
                futures.append(case_pool.submit(
                    run_tests.run_case, TB, name, compile_args,
                    [f"+scenario={scenario}"] + run_args, build, args.seed, builds[b]))
        results = [f.result() for f in futures]

    failed = 0
    table = []
    for name, ok, why, took in results:
        print(f"{'PASS' if ok else 'FAIL':5} {name} ({took:.0f} s) {why}".rstrip())
        failed += not ok
        if "latency" in name:
            table += latency_table(name, build / name)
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
