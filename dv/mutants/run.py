#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the tree and run its bench case."""

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from pathlib import Path

from draw import ROOT, TABLE, read_table

sys.path.insert(0, str(ROOT / "dv"))
import run_tests  # noqa: E402

MAX_WAIVERS = 2
RUNNER = "dv/run_tests.py"
RESULT_LINE = re.compile(r"^(PASS|FAIL|XFAIL)\s+(\S+)(?: \((\d+) s\))?\s*(.*)$")

# Order in which a row's cases decide its result
PRECEDENCE = ["line gone", "no build", "killed", "error", "survived"]


def check_committed(table):
    """The table must be committed before any run, so refuse a changed or new one."""
    def git(*words):
        return subprocess.run(["git", "-C", str(ROOT), *words], capture_output=True, text=True)

    if git("check-ignore", "-q", str(table)).returncode == 0:
        return None
    if git("ls-files", "--error-unmatch", str(table)).returncode != 0:
        return f"{table} is not committed"
    if git("diff", "--quiet", "HEAD", "--", str(table)).returncode != 0:
        return f"{table} differs from the committed version"
    return None


def bench_of(case):
    return case.split(".", 1)[0]


def copy_tree(target, benches):
    """Sources the runner needs, with only the benches this run uses."""
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    skip = shutil.ignore_patterns("__pycache__", "*.pyc")
    for name in ("rtl", "model", "sw"):
        if (ROOT / name).exists():
            shutil.copytree(ROOT / name, target / name, ignore=skip)
    shutil.copy2(ROOT / "Makefile", target / "Makefile")

    def skip_dv(directory, names):
        ignored = set(skip(directory, names))
        if Path(directory) == ROOT / "dv" / "tb":
            ignored |= {n for n in names if n not in benches}
        if Path(directory) == ROOT / "dv":
            ignored.add("mutants")
        return ignored

    shutil.copytree(ROOT / "dv", target / "dv", ignore=skip_dv)


def keep_cases(target, cases):
    """Cut each copied runs file down to the named cases, because the runner matches by prefix."""
    for bench in {bench_of(c) for c in cases}:
        runs = target / "dv" / "tb" / bench / "runs"
        if not runs.exists():
            continue
        wanted = {c.split(".", 1)[1] for c in cases if bench_of(c) == bench and "." in c}
        lines = [line for line in runs.read_text().splitlines()
                 if line.split() and line.split()[0] in wanted]
        runs.write_text("".join(line + "\n" for line in lines))


def case_exists(case):
    bench = ROOT / "dv" / "tb" / bench_of(case)
    if not (bench / "files.f").exists():
        return False
    runs = bench / "runs"
    if not runs.exists():
        return case == bench.name
    names = {line.split()[0] for line in runs.read_text().splitlines()
             if line.split() and not line.startswith("#")}
    return "." in case and case.split(".", 1)[1] in names


def run_cases(target, cases, timeout, args, first_kill=False):
    """Run the copy's own runner and return {case: (result, detail)}.

    With first_kill the run stops at the first killing case, and the cases not
    yet finished get no result. Only a row with a single build may stop early,
    since a failed build of another parameter set would rank above the kill.
    """
    log = target / "mutant.log"
    command = [sys.executable, RUNNER, "--no-model", "--jobs", str(len(cases)), "--build-jobs", "1",
               "--build-threads", str(args.build_threads), "--runtime", str(args.runtime),
               "--build", str(target / "build"), *cases]
    outcome = {}
    stopped = False
    expired = threading.Event()
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=target, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                   text=True, errors="replace", start_new_session=True)

        def expire():
            expired.set()
            os.killpg(process.pid, signal.SIGKILL)

        timer = threading.Timer(timeout, expire)
        timer.start()
        for line in process.stdout:
            out.write(line)
            match = RESULT_LINE.match(line.rstrip("\n"))
            if not match or match.group(2) not in cases:
                continue
            state, name, why = match.group(1), match.group(2), match.group(4)
            if state == "PASS":
                outcome[name] = ("survived", "test passed")
            elif why.startswith("build failed"):
                outcome[name] = ("no build", str(target / "build" / why.split("see ", 1)[-1]))
            elif why.startswith("stimulus generation failed"):
                outcome[name] = ("error", why)
            else:
                outcome[name] = ("killed", why)
                if first_kill:
                    timer.cancel()
                    stopped = True
                    out.write(f"stopped after the first kill ({name})\n")
                    os.killpg(process.pid, signal.SIGKILL)
                    break
        process.wait()
        timer.cancel()
    if expired.is_set() and not stopped:
        return {case: ("killed", f"no result within {timeout} s") for case in cases}
    if not stopped:
        for case in cases:
            outcome.setdefault(case, ("error", f"no result line, see {log}"))
    return outcome


def drop_objects(target):
    """Free the Verilator output of a finished copy, keeping its build logs."""
    for obj in (target / "build" / "obj").glob("*"):
        for item in obj.iterdir():
            if item.is_dir():
                shutil.rmtree(item)
            elif item.name != "build.log":
                item.unlink()


def locate(row):
    """Line index of the old text in the current file, or an explanation."""
    path = ROOT / row["file"]
    if not path.exists():
        return None, "file gone"
    lines = path.read_text().splitlines()
    number = int(row["line"])
    if 0 < number <= len(lines) and lines[number - 1] == row["old"]:
        return number - 1, ""
    found = [i for i, text in enumerate(lines) if text == row["old"]]
    if len(found) == 1:
        return found[0], f"moved to line {found[0] + 1}"
    return None, "old text not found" if not found else "old text moved and is not unique"


def run_mutant(row, work, args):
    start = time.time()
    index, note = locate(row)
    if index is None:
        return row, "line gone", note, 0.0
    cases = row["test"].split()
    target = work / row["id"]
    copy_tree(target, {bench_of(c) for c in cases})
    keep_cases(target, cases)

    # Apply the fault on the copy only
    path = target / row["file"]
    text = path.read_text()
    lines = text.splitlines()
    lines[index] = row["new"]
    path.write_text("\n".join(lines) + ("\n" if text.endswith("\n") else ""))

    benches = {bench_of(case): ROOT / "dv" / "tb" / bench_of(case) for case in cases}
    builds = {run_tests.build_key(benches[bench_of(name)], compile_args)
              for bench in benches.values() for name, compile_args, _ in run_tests.cases_of(bench)
              if name in cases}
    outcome = run_cases(target, cases, args.timeout, args, first_kill=len(builds) == 1)
    result = min((r for r, _ in outcome.values()), key=PRECEDENCE.index)
    detail = "; ".join(f"{c}: {d}" for c, (r, d) in outcome.items() if r == result)
    if note:
        detail = f"{note}; {detail}"
    if not args.keep:
        drop_objects(target)
    return row, result, detail, time.time() - start


def known_survivors():
    """Survivors listed in the README's known issues, which report but do not fail the run."""
    return {name: reason for name, reason in run_tests.known_issues().items() if re.fullmatch(r"M\d+", name)}


def earlier_results(folder):
    """{case: (passed, seconds)} of a make test run on the same sources, seed and build flags."""
    path = Path(folder) / "results.tsv" if folder else None
    if not path or not path.exists():
        return {}
    lines = path.read_text().splitlines()
    if not lines or lines[0] != f"sources {run_tests.fingerprint()} seed 1 coverage 1":
        return {}
    return {name: (state == "PASS", int(seconds))
            for name, state, seconds in (line.split("\t") for line in lines[1:])}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--units", nargs="*", default=[], help="units to run, all by default")
    parser.add_argument("--ids", nargs="*", default=[], help="mutant ids to run, all by default")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 4) // 2))
    parser.add_argument("--build-threads", type=int, default=2, help="make jobs of one build")
    parser.add_argument("--baseline", help="build folder of a make test run whose passes stand for the baseline")
    parser.add_argument("--work", default=str(ROOT / "build" / "mutants"))
    parser.add_argument("--timeout", type=int, default=3600, help="seconds for one mutant")
    parser.add_argument("--keep", action="store_true", help="keep the Verilator objects")
    parser.add_argument("--equivalent", nargs="*", default=[],
                        help="survivors proved equivalent (make equiv)")
    args = parser.parse_args()

    table = Path(args.table).resolve()
    work = Path(args.work).resolve()
    if not table.exists():
        print(f"no mutant table at {table}")
        print("0 passed, 1 failed")
        return 1
    problem = check_committed(table)
    if problem:
        print(problem)
        print("0 passed, 1 failed")
        return 1
    rows = read_table(table)

    # Waivers and unknown cases are table errors
    errors = []
    waived = [row["id"] for row in rows if row["waiver"].strip()]
    if len(waived) > MAX_WAIVERS:
        errors.append(f"{len(waived)} waivers ({' '.join(waived)}), at most {MAX_WAIVERS} allowed")
    units = {u for word in args.units for u in word.split(",") if u}
    ids = {i for word in args.ids for i in word.split(",") if i}
    selected = [row for row in rows
                if (not units or row["unit"] in units) and (not ids or row["id"] in ids)]
    for row in selected:
        errors += [f"{row['id']}: no bench case {case}" for case in row["test"].split()
                   if not case_exists(case)]
    if not selected:
        errors.append("no mutant selected")
    if errors:
        print("\n".join(errors))
        print(f"0 passed, {len(errors)} failed")
        return 1

    # Unmutated cases first, since a kill means nothing on a failing bench. A case
    # that passed in make test on the same sources is not run again.
    work.mkdir(parents=True, exist_ok=True)
    args.runtime = work / "runtime"
    cases = sorted({case for row in selected for case in row["test"].split()})
    earlier = earlier_results(args.baseline)
    passed_before = [case for case in cases if earlier.get(case, (False,))[0]]
    if passed_before:
        print(f"baseline, passed in make test: {' '.join(passed_before)}", flush=True)
    rerun = [case for case in cases if case not in passed_before]
    baseline = {}
    if rerun:
        print(f"baseline: {' '.join(rerun)}", flush=True)
        baseline_dir = work / "baseline"
        copy_tree(baseline_dir, {bench_of(c) for c in rerun})
        keep_cases(baseline_dir, rerun)
        baseline = run_cases(baseline_dir, rerun, args.timeout, args)
        if not args.keep:
            drop_objects(baseline_dir)
    broken = {c for c, (result, _) in baseline.items() if result != "survived"}
    for case in sorted(broken):
        print(f"baseline {case} fails: {baseline[case][1]}")

    results = []
    runnable = [row for row in selected if not broken & set(row["test"].split())]
    for row in selected:
        if row not in runnable:
            results.append((row, "error", "bench fails without the mutant", 0.0))

    # Rows with the longest cases start first
    runnable.sort(key=lambda row: -max(earlier.get(case, (True, 0))[1] for case in row["test"].split()))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = [pool.submit(run_mutant, row, work, args) for row in runnable]
        for future in concurrent.futures.as_completed(futures):
            row, result, detail, took = future.result()
            results.append((row, result, detail, took))
            print(f"{row['id']} {result} ({took:.0f} s)", flush=True)

    # Results table
    results.sort(key=lambda item: item[0]["id"])
    print()
    header = ("id", "unit", "kind", "operator", "test", "result", "time", "detail")
    lines = [header]
    passed = 0
    failed = 0
    known = known_survivors()
    equivalent = {i for word in args.equivalent for i in word.split(",") if i}
    for row, result, detail, took in results:
        shown = result
        if result == "killed":
            passed += 1
        elif result == "survived" and row["waiver"].strip():
            shown = "waived"
            detail = row["waiver"].strip()
        elif result == "survived" and row["id"] in equivalent:
            shown = "equivalent"
            detail = "see make equiv"
        elif result == "survived" and row["id"] in known:
            shown = "known"
            detail = known[row["id"]]
        else:
            failed += 1
            if result in ("no build", "line gone"):
                detail = f"remove the row ({detail})"
        lines.append((row["id"], row["unit"], row["kind"], row["operator"], row["test"],
                      shown, f"{took:.0f} s", detail))
    widths = [max(len(line[i]) for line in lines) for i in range(len(header) - 1)]
    for line in lines:
        print("  ".join(text.ljust(width) for text, width in zip(line, widths)) + "  " + line[-1])
    with open(work / "results.tsv", "w") as out:
        out.writelines("\t".join(line) + "\n" for line in lines)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed or broken else 0


if __name__ == "__main__":
    sys.exit(main())
