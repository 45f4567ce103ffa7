#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the original RTL with eqy."""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

from draw import ROOT, TABLE, read_table
from run import locate

# Parameter sets beyond the defaults, where the defaults leave the mutated line idle
PARAMETERS = {
    "M015": [{"DELAY": 2}, {"DELAY": 1}],
}

# The sat strategy is left out because it passed a mutant the benches kill (M010).
# Out-of-range selects are let through, reading as X by the LRM, so that a
# mutant widening a slice (M003) elaborates.
TEMPLATE = """\
[options]
splitnets on

[gold]
read_slang --allow-toplevel-iface-ports -Wno-range-oob -F {gold}/rtl/dvr_files.f --top {top}{params}
prep -top {top}
memory_map
opt_clean

[gate]
read_slang --allow-toplevel-iface-ports -Wno-range-oob -F {gate}/rtl/dvr_files.f --top {top}{params}
prep -top {top}
memory_map
opt_clean

[strategy sby]
use sby
depth 10
engine smtbmc bitwuzla
"""


def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    return match.group(1)


def build_copy(row, index, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", target / "rtl")

    path = target / row["file"]
    text = path.read_text()
    lines = text.splitlines()
    lines[index] = row["new"]
    path.write_text("\n".join(lines) + ("\n" if text.endswith("\n") else ""))


def prove(top, params, target, timeout, jobs):
    """Run one eqy job and return (result, detail)."""
    suffix = "".join(f"_{name}{value}" for name, value in params.items())
    name = f"{top}{suffix}"
    config = target / f"{name}.eqy"
    options = "".join(f" -G {key}={value}" for key, value in params.items())
    config.write_text(TEMPLATE.format(gold=ROOT, gate=target, top=top, params=options))

    log = target / f"{name}.log"
    command = ["eqy", "-f", "-j", str(jobs), "-d", str(target / name), str(config)]
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=target, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            # eqy leaves make, yosys and the solvers running unless the whole group goes
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "not proved", f"{name}: no result within {timeout} s, see {log}"

    text = log.read_text(errors="replace")
    if process.returncode == 0 and "Successfully proved designs equivalent" in text:
        return "proved", name
    if re.search(r"(failed to prove|counterexample|not equivalent)", text, re.IGNORECASE):
        return "differs", f"{name}: see {log}"
    return "not proved", f"{name}: eqy returned {process.returncode}, see {log}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--work", default=str(ROOT / "build" / "equiv"))
    parser.add_argument("--timeout", type=int, default=180, help="seconds for one eqy run")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 4, help="eqy make jobs")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(Path(args.table))}
    work = Path(args.work).resolve()
    passed = 0
    failed = 0

    for identifier in [i for word in args.ids for i in word.split(",") if i]:
        start = time.time()
        row = rows.get(identifier)
        if row is None:
            result, detail = "not proved", "no such row"
        else:
            index, note = locate(row)
            if index is None:
                result, detail = "not proved", note
            else:
                target = work / identifier
                build_copy(row, index, target)
                top = module_of(ROOT / row["file"])
                outcomes = [prove(top, params, target, args.timeout, args.jobs)
                            for params in [{}] + PARAMETERS.get(identifier, [])]

                # Every parameter set has to hold
                order = ["differs", "not proved", "proved"]
                result = min((r for r, _ in outcomes), key=order.index)
                detail = "; ".join(d for r, d in outcomes if r == result)

        if result == "proved":
            passed += 1
        else:
            failed += 1
        print(f"{identifier} {result} ({time.time() - start:.0f} s) {detail}", flush=True)

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
