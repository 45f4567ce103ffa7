#!/usr/bin/env python3
"""Merge the coverage data of make test per build and report units and cover points."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

EXCLUSIONS = Path(__file__).resolve().parent / "exclusions.txt"
BUILDS = ("large", "small")

# Units of the design. A file belongs to the longest unit name that prefixes
# it, and the header route, the LLR split and the package belong to dvr_rx.
UNITS = (
    "dvr_rx", "dvr_ram_1p", "dvr_ram_2p", "dvr_fifo", "dvr_tag_queue", "dvr_cmult", "dvr_cordic",
    "dvr_recip", "dvr_rsqrt", "dvr_regs", "dvr_fe", "dvr_agc_det", "dvr_sync", "dvr_fft_win",
    "dvr_fft", "dvr_fdbuf", "dvr_chest", "dvr_track", "dvr_mimo_prep", "dvr_coef_store",
    "dvr_mimo_det", "dvr_demap", "dvr_deint", "dvr_viterbi", "dvr_hdr", "dvr_payload",
    "dvr_pkt_ctrl", "dvr_outbuf",
)
UNIT_OF = {"dvr_hdr_route": "dvr_rx", "dvr_llr_split": "dvr_rx", "dvr_pkg": "dvr_rx"}

POINT = re.compile(r"^C '(.*)' (\d+)$")


class Failure(Exception):
    pass


def unit_of(path):
    stem = Path(path).stem
    if stem in UNIT_OF:
        return UNIT_OF[stem]
    matches = [u for u in UNITS if stem == u or stem.startswith(u + "_")]
    if not matches:
        raise Failure(f"{path} belongs to no unit; add it to UNITS in {Path(__file__).name}")
    return max(matches, key=len)


def builds_of(name):
    """A case named for a build counts in that build, a unit case in both."""
    named = [b for b in BUILDS if re.search(rf"(^|[._]){b}($|[._])", name)]
    return named or list(BUILDS)


def read_points(path):
    """Points of a coverage data file as (fields, count)."""
    points = []
    lines = path.read_text(errors="replace").splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Failure(f"{path}: not a coverage data file")
    for number, line in enumerate(lines[1:], 2):
        match = POINT.match(line)
        if not match:
            raise Failure(f"{path} line {number} not parsed: {line[:80]!r}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, sep, value = item.partition("\x02")
            if not sep:
                raise Failure(f"{path} line {number} has a field without a value")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def lines_of(spec):
    for part in spec.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def read_exclusions():
    """Exclusions as (file, kind, source text, reason); kind is line or branch:<if|else|...>.

    A file may name one build in parentheses, "rtl/x.sv (small)", for code that
    only that build's parameters leave unreachable.
    """
    rows = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        parts = [p.strip() for p in line.split("|")]
        if len(parts) != 4 or not all(parts):
            raise Failure(f"{EXCLUSIONS.name} line {number}: want 'file | kind | source text | reason'")
        if parts[0].startswith("cover"):
            if parts[1] != "bin" or not re.fullmatch(r"cover(\.(large|small))?", parts[0]):
                raise Failure(f"{EXCLUSIONS.name} line {number}: want 'cover[.<build>] | bin | <name> | reason'")
        elif not re.fullmatch(r"line|branch:\w+", parts[1]):
            raise Failure(f"{EXCLUSIONS.name} line {number}: kind must be line or branch:<name>")
        elif not re.fullmatch(r"\S+( \((large|small)\))?", parts[0]):
            raise Failure(f"{EXCLUSIONS.name} line {number}: want 'file' or 'file (<build>)'")
        rows.append(tuple(parts) + (number,))
    return rows


def figures(points, exclusions, build=None):
    """Per-unit line and branch counts of one build, with the exclusions each one used."""
    sources = {}
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    for fields, count in points:
        kind = fields.get("t")
        path = fields.get("f", "")
        if kind not in ("line", "branch") or not path.startswith("rtl/"):
            continue
        if kind == "line":
            for line in lines_of(fields.get("S", fields["l"])):
                key = (path, line)
                line_hits[key] = max(line_hits[key], count)
        else:
            key = (path, int(fields["l"]), fields["n"], fields["o"])
            branch_hits[key] += count

    def text(path, line):
        if path not in sources:
            sources[path] = (ROOT / path).read_text(errors="replace").splitlines()
        return sources[path][line - 1].strip() if line <= len(sources[path]) else ""

    excluded = set()
    used = defaultdict(int)
    for path, kind, source, reason, number in exclusions:
        if kind == "bin":
            continue
        path, _, only = path.partition(" (")
        if only and build is not None and only.rstrip(")") != build:
            continue
        if kind == "line":
            keys = [k for k in line_hits if k[0] == path and text(*k) == source]
        else:
            keys = [k for k in branch_hits
                    if k[0] == path and "branch:" + k[3] == kind and text(k[0], k[1]) == source]
        for key in keys:
            excluded.add((kind == "line",) + key)
            used[number] += 1

    units = defaultdict(lambda: [0, 0, 0, 0])
    for key, count in line_hits.items():
        if (True,) + key in excluded:
            continue
        unit = units[unit_of(key[0])]
        unit[0] += count > 0
        unit[1] += 1
    for key, count in branch_hits.items():
        if (False,) + key in excluded:
            continue
        unit = units[unit_of(key[0])]
        unit[2] += count > 0
        unit[3] += 1
    missed = {"lines": sorted(k for k, c in line_hits.items() if c == 0 and (True,) + k not in excluded),
              "branches": sorted(k for k, c in branch_hits.items() if c == 0 and (False,) + k not in excluded)}
    return units, used, missed


def cover_points(points):
    """Bins of the test plan's covergroups; the checkers' cover properties are left to their benches."""
    bins = defaultdict(int)
    for fields, count in points:
        if fields.get("t") == "covergroup":
            bins[fields["h"]] += count
    return bins


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--tests", default=str(ROOT / "build" / "tests"), help="build folder of make test")
    parser.add_argument("--work", default=str(ROOT / "build" / "coverage"))
    parser.add_argument("--limit", type=float, default=90.0, help="percent of lines and of branches")
    parser.add_argument("--misses", action="store_true", help="list every missed line and branch")
    args = parser.parse_args()
    tests, work = Path(args.tests), Path(args.work)
    work.mkdir(parents=True, exist_ok=True)
    known = run_tests.known_issues()

    def listed(*names):
        return next((n for n in names if n in known), None)

    # Every simulated case must have left its data
    files = defaultdict(list)
    absent = []
    for tb in sorted(p for p in run_tests.TB_DIR.glob("*") if (p / "files.f").exists()):
        for name, _, _ in run_tests.cases_of(tb):
            data = tests / name / run_tests.COVERAGE_FILE
            if data.exists():
                for build in builds_of(name):
                    files[build].append(data)
            elif name in known:
                print(f"no coverage data from {name}, listed as a known issue")
            else:
                absent.append(name)
    if not files:
        raise Failure(f"no coverage data in {tests}; run make test first")

    # The figures of the cases found are still printed, and the run fails
    exclusions = read_exclusions()
    used_anywhere = defaultdict(int)
    failures = [f"no coverage data from {name}" for name in absent]
    waived = []
    for build in BUILDS:
        merged = work / f"{build}.dat"
        command = ["verilator_coverage", "--write", str(merged), "--write-info", str(work / f"{build}.info")]
        result = subprocess.run(command + [str(f) for f in files[build]], cwd=ROOT,
                                capture_output=True, text=True)
        if result.returncode != 0 or not merged.exists():
            raise Failure(f"verilator_coverage failed for the {build} build: {result.stderr.strip()[-400:]}")
        points = read_points(merged)
        units, used, missed = figures(points, exclusions, build)
        for unit in UNITS:
            if unit not in units:
                failures.append(f"coverage.{build}.{unit}: no line or branch of the unit in the data")

        print(f"\n{build} build, {len(files[build])} cases merged")
        print(f"{'unit':18} {'lines':>16} {'branches':>17}")
        total = [0, 0, 0, 0]
        rows = sorted(units.items()) + [("design", None)]
        for unit, counts in rows:
            if counts is None:
                counts = total
            else:
                total = [a + b for a, b in zip(total, counts)]
            lines, branches = percent(counts[0], counts[1]), percent(counts[2], counts[3])
            print(f"{unit:18} {counts[0]:>6}/{counts[1]:<6} {lines:5.1f}% "
                  f"{counts[2]:>6}/{counts[3]:<6} {branches:5.1f}%")
            if min(lines, branches) < args.limit:
                name = listed(f"coverage.{build}.{unit}", f"coverage.{unit}")
                what = f"coverage.{build}.{unit}: lines {lines:.1f}%, branches {branches:.1f}%"
                (waived if name else failures).append(what)

        # The plan's cover points come from the top-level scenarios alone. The target
        # bench carries the same covergroups but never samples them, and its counters
        # start from random values.
        bins = defaultdict(int)
        for data in files[build]:
            if data.parent.name.startswith("top_e2e."):
                for name, count in cover_points(read_points(data)).items():
                    bins[name] += count
        if not bins:
            failures.append(f"cover.{build}: no cover point in the data")
        print(f"\ncover points, {build} build")
        for name, count in sorted(bins.items()):
            rows = [r for r in exclusions if r[1] == "bin" and r[2] == name and r[0] in ("cover", f"cover.{build}")]
            for row in rows:
                used[row[4]] += 1
            print(f"  {name:52} {count:>9}{'  excluded' if rows else ''}")
            if count == 0 and not rows:
                what = f"cover.{build}.{name}: never hit"
                (waived if listed(f"cover.{build}.{name}", f"cover.{name}") else failures).append(what)

        if args.misses:
            for path, line in missed["lines"]:
                print(f"missed line {path}:{line}")
            for path, line, column, kind in missed["branches"]:
                print(f"missed branch {path}:{line} column {column} {kind}")
        for number, count in used.items():
            used_anywhere[number] += count

    for path, kind, source, _, number in exclusions:
        if not used_anywhere[number]:
            failures.append(f"exclusion on line {number} ({path}, {kind}) matches no point")

    print()
    for what in waived:
        print(f"below the limit, listed as a known issue: {what}")
    for what in failures:
        print(f"FAIL {what}")
    print(f"coverage: {len(failures)} failed, {len(waived)} known issues, limit {args.limit:.0f}%")
    return 1 if failures else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError, KeyError, ValueError) as error:
        print(f"coverage: FAILED: {error}")
        sys.exit(1)
