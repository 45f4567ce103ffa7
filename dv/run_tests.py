#!/usr/bin/env python3
"""Build and run every testbench case under dv/tb and the model's pytest suite."""

import argparse
import concurrent.futures
import os
import re
import shlex
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TB_DIR = ROOT / "dv" / "tb"
README = ROOT / "README.md"

# Functions are split at 500 statements. With coverage on, the top-level harness
# otherwise becomes one function of about 15,000 lines, which takes gcc about 25
# minutes where the split build takes one.
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "--x-assign", "unique",
    "--x-initial", "unique", "-O2", "-j", "4", "-Wno-lint", "-Wno-style",
    "--output-split-cfuncs", "500",
]

# Line, branch and cover-point data of every case, for make coverage. The
# replacement vl_stop writes the data of a case that stops on a failure too.
COVERAGE_FLAGS = [
    "--coverage-line", "--coverage-user", "-CFLAGS", "-DVL_USER_STOP",
    str(ROOT / "dv" / "coverage" / "dvr_coverage.vlt"), str(ROOT / "dv" / "lib" / "dvr_sim_stop.cpp"),
]
COVERAGE_FILE = "coverage.dat"


def known_issues():
    """Failing tests listed in the README's known-issues section as "- `name`: reason"."""
    names = {}
    if not README.exists():
        return names
    section = False
    for line in README.read_text().splitlines():
        if line.startswith("## "):
            section = line.strip().lower() == "## known issues"
            continue
        match = re.match(r"- `([^`]+)`:?\s*(.*)", line.strip())
        if section and match:
            names[match.group(1)] = match.group(2)
    return names


def cases_of(tb):
    runs = tb / "runs"
    if not runs.exists():
        return [(tb.name, [], [])]
    cases = []
    for line in runs.read_text().splitlines():
        words = shlex.split(line, comments=True)
        if not words:
            continue
        compile_args = [w for w in words[1:] if w.startswith("-G")]
        run_args = [w for w in words[1:] if w.startswith("+")]
        cases.append((f"{tb.name}.{words[0]}", compile_args, run_args))
    return cases


def run(cmd, cwd, log, timeout):
    with open(log, "a") as out:
        out.write("$ " + " ".join(cmd) + "\n")
        out.flush()
        try:
            proc = subprocess.run(cmd, cwd=cwd, stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            out.write(f"TIMEOUT after {timeout} s\n")
            return False
        except OSError as error:
            out.write(f"could not start: {error}\n")
            return False
    return proc.returncode == 0


def build_key(tb, compile_args):
    return tb.name + "".join("_" + re.sub(r"[^A-Za-z0-9]+", "", a) for a in compile_args)


def build_tb(tb, compile_args, build, coverage=False):
    """Verilate one testbench once for each set of compile-time parameters."""
    obj = build / "obj" / build_key(tb, compile_args)
    obj.mkdir(parents=True, exist_ok=True)
    log = obj / "build.log"
    log.write_text("")
    cmd = (["verilator"] + VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else [])
           + ["--Mdir", str(obj), "--top-module", f"tb_{tb.name}", "-o", "sim"]
           + compile_args + ["-f", str(tb / "files.f")])
    return run(cmd, ROOT, log, 2400)


def run_case(tb, name, compile_args, run_args, build, seed, built):
    case_dir = build / name
    case_dir.mkdir(parents=True, exist_ok=True)
    log = case_dir / "log.txt"
    log.write_text("")
    (case_dir / COVERAGE_FILE).unlink(missing_ok=True)
    start = time.time()
    if not built.result():
        return name, False, f"build failed, see obj/{build_key(tb, compile_args)}/build.log", 0.0

    gen = tb / "gen.py"
    if gen.exists():
        gen_cmd = [sys.executable, str(gen), str(case_dir)] + [a[1:] for a in run_args]
        if not run(gen_cmd, ROOT, log, 900):
            return name, False, "stimulus generation failed", time.time() - start

    sim = build / "obj" / build_key(tb, compile_args) / "sim"
    sim_cmd = [str(sim), f"+outdir={case_dir}", "+verilator+rand+reset+2",
               f"+verilator+seed+{seed}", f"+verilator+coverage+file+{case_dir / COVERAGE_FILE}"] + run_args
    ok = run(sim_cmd, case_dir, log, 1800)
    text = log.read_text(errors="replace")
    if not ok:
        return name, False, "simulation exited with an error", time.time() - start
    if "TEST FAILED" in text:
        return name, False, "TEST FAILED printed", time.time() - start
    if not re.search(r"^TEST PASSED", text, re.M):
        return name, False, "no TEST PASSED line", time.time() - start
    return name, True, "", time.time() - start


def run_pytest(build):
    log = build / "pytest.log"
    xml = build / "pytest.xml"
    cmd = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider", f"--junitxml={xml}",
           str(ROOT / "model" / "tests")]
    env = dict(os.environ, PYTHONPATH=str(ROOT / "model"))
    with open(log, "w") as out:
        subprocess.run(cmd, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, env=env, timeout=1800)
    results = []
    if not xml.exists():
        return [("model.pytest", False, "pytest wrote no report")]
    import xml.etree.ElementTree as ET
    for case in ET.parse(xml).getroot().iter("testcase"):
        name = "model." + case.get("classname", "").split(".")[-1] + "." + case.get("name")
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped")
        if skipped is not None and skipped.get("type") == "pytest.xfail":
            results.append((name, None, "expected failure: " + skipped.get("message", "")))
        elif skipped is not None:
            results.append((name, False, "skipped: " + skipped.get("message", "")))
        else:
            results.append((name, not failed, "see pytest.log" if failed else ""))
    if not results:
        results.append(("model.pytest", False, "no test collected"))
    return results


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-model", action="store_true")
    parser.add_argument("--no-coverage", action="store_true",
                        help="build without coverage, which leaves no data for make coverage")
    parser.add_argument("filter", nargs="*", help="run only cases whose name starts with one of these")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    known = known_issues()

    jobs = []
    for tb in sorted(p for p in TB_DIR.glob("*") if (p / "files.f").exists()):
        for name, compile_args, run_args in cases_of(tb):
            if args.filter and not any(name.startswith(f) for f in args.filter):
                continue
            jobs.append((tb, name, compile_args, run_args))

    results = []
    # Builds run first, and each case waits only for its own build
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as case_pool:
        builds = {}
        for tb, _, cargs, _ in jobs:
            key = build_key(tb, cargs)
            if key not in builds:
                builds[key] = pool.submit(build_tb, tb, cargs, build, not args.no_coverage)
        futures = [case_pool.submit(run_case, tb, name, cargs, rargs, build, args.seed,
                                    builds[build_key(tb, cargs)])
                   for tb, name, cargs, rargs in jobs]
        if not args.no_model and (not args.filter or any(f.startswith("model") for f in args.filter)):
            futures.append(pool.submit(run_pytest, build))
        for future in concurrent.futures.as_completed(futures):
            result = future.result()
            for name, ok, why, *rest in (result if isinstance(result, list) else [result]):
                results.append((name, ok, why))
                took = f" ({rest[0]:.0f} s)" if rest else ""
                state = "PASS" if ok else ("XFAIL" if ok is None else "FAIL")
                print(f"{state:5} {name}{took} {why}".rstrip(), flush=True)

    if not results:
        results.append(("run_tests", False, "no test was found"))
        print("FAIL  run_tests no test was found")
    passed = sum(1 for _, ok, _ in results if ok)
    expected = [n for n, ok, _ in results if ok is None or (not ok and n in known)]
    failed = [n for n, ok, _ in results if ok is False and n not in known]
    fixed = [n for n, ok, _ in results if ok and n in known]
    for name in expected:
        print(f"known issue, failed as listed: {name} {known.get(name, '')}".rstrip())
    for name in fixed:
        print(f"listed as a known issue but passed: {name}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
