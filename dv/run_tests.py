#!/usr/bin/env python3
"""Build and run every testbench case under dv/tb and the model's pytest suite."""

import argparse
import concurrent.futures
import hashlib
import os
import queue
import re
import shlex
import shutil
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TB_DIR = ROOT / "dv" / "tb"
README = ROOT / "README.md"

# Functions are split at 500 statements. With coverage on, the top-level harness
# otherwise becomes one function of about 15,000 lines, which takes gcc about 25
# minutes where the split build takes one. Verilator writes the C++ and make
# builds it (build_tb), which is what --binary would do in one step.
VERILATOR_FLAGS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "--x-assign", "unique",
    "--x-initial", "unique", "-O2", "-j", "4", "-Wno-lint", "-Wno-style",
    "--output-split-cfuncs", "500",
]
BUILD_THREADS = 4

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


def defaults_of(tb):
    """Parameter defaults of a bench's top module."""
    source = tb / f"tb_{tb.name}.sv"
    text = source.read_text() if source.exists() else ""
    found = re.findall(r"parameter\s+(?:int\s+)?(\w+)\s*=\s*(\d+)\s*[;,)]", text)
    names = [name for name, _ in found]
    return {name: value for name, value in found if names.count(name) == 1}


def build_key(tb, compile_args):
    """One binary per set of parameters, where a parameter set to its default is left out."""
    defaults = defaults_of(tb)
    kept = [a for a in compile_args if defaults.get(a[2:].partition("=")[0]) != a.partition("=")[2]]
    return tb.name + "".join("_" + re.sub(r"[^A-Za-z0-9]+", "", a) for a in kept)


def share_runtime(obj, makefile, runtime, log):
    """Copy Verilator's run-time objects from the shared folder, or compile and add them there.

    They take more than half of a unit bench's build and are the same for every bench
    with the same switches, so each is compiled once per compile command. A copy is
    newer than the makefile, so make keeps it.
    """
    classes = (obj / makefile.replace(".mk", "_classes.mk")).read_text()
    names = re.findall(r"^  (verilated\w*) \\$", classes, re.M)
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
    runtime.mkdir(parents=True, exist_ok=True)
    for name in names:
        command = subprocess.run(["make", "-s", "-n", "-f", makefile, f"{name}.o"], cwd=obj,
                                 capture_output=True, text=True).stdout
        if not command.strip():
            continue
        key = hashlib.sha1((version + command.replace(str(obj), ".")).encode()).hexdigest()[:16]
        shared = runtime / f"{name}_{key}.o"
        if shared.exists():
            shutil.copy(shared, obj / f"{name}.o")
        elif run(["make", "-f", makefile, f"{name}.o"], obj, log, 600):
            temporary = runtime / f"{shared.name}.{os.getpid()}.tmp"
            shutil.copy(obj / f"{name}.o", temporary)
            os.replace(temporary, shared)


def build_tb(tb, compile_args, build, coverage=False, threads=BUILD_THREADS, runtime=None):
    """Verilate one testbench once for each set of compile-time parameters."""
    obj = build / "obj" / build_key(tb, compile_args)
    obj.mkdir(parents=True, exist_ok=True)
    log = obj / "build.log"
    log.write_text("")
    (obj / "sim").unlink(missing_ok=True)
    cmd = (["verilator"] + VERILATOR_FLAGS + (COVERAGE_FLAGS if coverage else [])
           + ["--Mdir", str(obj), "--top-module", f"tb_{tb.name}", "-o", "sim"]
           + compile_args + ["-f", str(tb / "files.f")])
    if not run(cmd, ROOT, log, 2400):
        return False
    makefile = f"Vtb_{tb.name}.mk"
    runtime = Path(runtime or build / "obj" / ("runtime_coverage" if coverage else "runtime"))
    share_runtime(obj, makefile, runtime, log)
    return run(["make", "-f", makefile, "-j", str(threads)], obj, log, 2400)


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


def write_results(build, sources, results):
    """Case results for make mutants, headed by what they ran on."""
    lines = [sources + "\n"]
    lines += [f"{name}\t{'PASS' if ok else 'FAIL'}\t{took:.0f}\n" for name, ok, _, took in results]
    (build / "results.tsv").write_text("".join(lines))


def fingerprint():
    """Hash of every file that a bench case is built or generated from."""
    digest = hashlib.sha1()
    for folder in ("rtl", "dv", "model", "sw"):
        for path in sorted((ROOT / folder).rglob("*")):
            skipped = path.suffix == ".pyc" or any(part in ("mutants", "formal", "__pycache__")
                                                   for part in path.relative_to(ROOT).parts)
            if path.is_file() and not skipped:
                digest.update(str(path.relative_to(ROOT)).encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()


def main():
    cpus = os.cpu_count() or 2
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=str(ROOT / "build" / "tests"))
    parser.add_argument("--jobs", type=int, default=max(1, cpus // 2), help="cases at a time")
    parser.add_argument("--build-jobs", type=int, default=max(1, cpus // BUILD_THREADS),
                        help="builds at a time, at most --jobs")
    parser.add_argument("--build-threads", type=int, default=BUILD_THREADS, help="make jobs of one build")
    parser.add_argument("--runtime", help="folder of Verilator's shared run-time objects")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--no-model", action="store_true")
    parser.add_argument("--no-coverage", action="store_true",
                        help="build without coverage, which leaves no data for make coverage")
    parser.add_argument("filter", nargs="*", help="run only cases whose name starts with one of these")
    args = parser.parse_args()

    build = Path(args.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    known = known_issues()
    (build / "results.tsv").unlink(missing_ok=True)
    sources = f"sources {fingerprint()} seed {args.seed} coverage {int(not args.no_coverage)}"

    groups = {}
    for tb in sorted(p for p in TB_DIR.glob("*") if (p / "files.f").exists()):
        for name, compile_args, run_args in cases_of(tb):
            if args.filter and not any(name.startswith(f) for f in args.filter):
                continue
            groups.setdefault(build_key(tb, compile_args), []).append((tb, name, compile_args, run_args))

    # The top-level builds go first and then the ones with the most cases, and each
    # build queues its cases when it is done, so the long cases start early and no
    # case slot waits for a build.
    order = sorted(groups, key=lambda key: (not key.startswith("top_"), -len(groups[key])))
    coverage = not args.no_coverage
    finished = queue.Queue()
    expected = sum(len(cases) for cases in groups.values())
    results = []
    with concurrent.futures.ThreadPoolExecutor(min(args.jobs, args.build_jobs)) as build_pool, \
            concurrent.futures.ThreadPoolExecutor(args.jobs) as case_pool:
        def queue_cases(key, built):
            for tb, name, compile_args, run_args in groups[key]:
                case_pool.submit(run_case, tb, name, compile_args, run_args, build, args.seed,
                                 built).add_done_callback(finished.put)

        if not args.no_model and (not args.filter or any(f.startswith("model") for f in args.filter)):
            case_pool.submit(run_pytest, build).add_done_callback(finished.put)
            expected += 1
        for key in order:
            tb, _, compile_args, _ = groups[key][0]
            built = build_pool.submit(build_tb, tb, compile_args, build, coverage, args.build_threads,
                                       args.runtime)
            built.add_done_callback(lambda future, key=key: queue_cases(key, future))

        for _ in range(expected):
            result = finished.get().result()
            for name, ok, why, *rest in (result if isinstance(result, list) else [result]):
                results.append((name, ok, why, rest[0] if rest else 0.0))
                took = f" ({rest[0]:.0f} s)" if rest else ""
                state = "PASS" if ok else ("XFAIL" if ok is None else "FAIL")
                print(f"{state:5} {name}{took} {why}".rstrip(), flush=True)

    if not results:
        results.append(("run_tests", False, "no test was found", 0.0))
        print("FAIL  run_tests no test was found")
    write_results(build, sources, results)
    passed = sum(1 for _, ok, _, _ in results if ok)
    expected = [n for n, ok, _, _ in results if ok is None or (not ok and n in known)]
    failed = [n for n, ok, _, _ in results if ok is False and n not in known]
    fixed = [n for n, ok, _, _ in results if ok and n in known]
    for name in expected:
        print(f"known issue, failed as listed: {name} {known.get(name, '')}".rstrip())
    for name in fixed:
        print(f"listed as a known issue but passed: {name}")
    print(f"{passed} passed, {len(failed)} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
