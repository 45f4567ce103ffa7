#!/usr/bin/env python3
"""Run the SymbiYosys proofs and covers of dv/formal in parallel."""

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent


def tasks_of(sby):
    """Task names listed in an sby file's [tasks] section."""
    tasks = []
    section = None
    for line in sby.read_text().splitlines():
        line = line.strip()
        if line.startswith("["):
            section = line
            continue
        if section == "[tasks]" and line and not line.startswith("#"):
            tasks.append(line.split()[0])
    # The fault task only runs against a planted fault
    tasks = [task for task in tasks if task != "fault"]
    return tasks


def run_task(sby, task, work, timeout, name=None):
    """One sby task. Anything but a PASS status within the time-out is a failure."""
    name = name or f"{sby.stem}.{task}"
    target = work / name
    log = work / f"{name}.log"
    start = time.time()
    with open(log, "w") as out:
        process = subprocess.Popen(["sby", "-f", "-d", str(target), sby.name, task], cwd=sby.parent,
                                   stdout=out, stderr=subprocess.STDOUT, start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return name, "TIMEOUT", time.time() - start, log
    status = target / "status"
    verdict = status.read_text().split()[0] if status.exists() else "ERROR"
    if process.returncode != 0 and verdict == "PASS":
        verdict = "ERROR"
    return name, verdict, time.time() - start, log


def read_faults():
    """Rows of faults.tsv: proof, file, line as in the RTL, line with the fault."""
    rows = []
    for line in (HERE / "faults.tsv").read_text().splitlines():
        if line.strip() and not line.startswith("#"):
            proof, path, original, faulty = line.split("\t")
            rows.append((proof, path, original, faulty))
    return rows


def run_fault(row, work, timeout):
    """Plant one fault in a copy of the RTL and run the proof, which has to fail."""
    proof, path, original, faulty = row
    copy = work / "faults" / proof
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(ROOT / "rtl", copy / "rtl")
    shutil.copytree(HERE, copy / "dv" / "formal", ignore=shutil.ignore_patterns("__pycache__"))
    text = (copy / path).read_text()
    lines = text.split("\n")
    hits = [i for i, line in enumerate(lines) if line == original]
    if len(hits) != 1:
        return proof, f"line found {len(hits)} times in {path}", 0.0, None
    lines[hits[0]] = faulty
    (copy / path).write_text("\n".join(lines))
    sby = copy / "dv" / "formal" / f"{proof}.sby"
    return run_task(sby, "fault", copy, timeout, name=f"{proof}.fault")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("names", nargs="*", help="sby file stems to run, all by default")
    parser.add_argument("--work", default="build/formal")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=240, help="seconds for one task")
    parser.add_argument("--faults", action="store_true",
                        help="plant each fault of faults.tsv in a copy, every proof has to fail")
    args = parser.parse_args()

    if args.faults:
        work = Path(args.work).resolve()
        rows = [r for r in read_faults() if not args.names or r[0] in args.names]
        caught = 0
        missed = 0
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            futures = [pool.submit(run_fault, row, work, args.timeout) for row in rows]
            for future in concurrent.futures.as_completed(futures):
                name, verdict, seconds, log = future.result()
                if verdict == "FAIL":
                    caught += 1
                    print(f"{name} with its fault: FAIL as it should ({seconds:.0f} s)", flush=True)
                else:
                    missed += 1
                    print(f"{name} with its fault: {verdict} ({seconds:.0f} s), see {log}", flush=True)
        print(f"{caught} faults caught, {missed} missed")
        return 1 if missed or not rows else 0

    work = Path(args.work).resolve()
    work.mkdir(parents=True, exist_ok=True)
    files = sorted(HERE.glob("*.sby"))
    if args.names:
        files = [f for f in files if f.stem in args.names]
        missing = set(args.names) - {f.stem for f in files}
        if missing:
            print(f"no such proof: {' '.join(sorted(missing))}")
            return 1
    jobs = [(sby, task) for sby in files for task in tasks_of(sby)]

    passed = 0
    failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_task, sby, task, work, args.timeout) for sby, task in jobs]
        for future in concurrent.futures.as_completed(futures):
            name, verdict, seconds, log = future.result()
            if verdict == "PASS":
                passed += 1
                print(f"{name} PASS ({seconds:.0f} s)", flush=True)
            else:
                failed += 1
                print(f"{name} {verdict} ({seconds:.0f} s), see {log}", flush=True)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not jobs else 0


if __name__ == "__main__":
    sys.exit(main())
