#!/usr/bin/env python3
"""Synthesis of a hierarchical design with one Yosys process per unique module.

Runs inside the flow's synthesis step, after elaboration has written the
canonical RTLIL, and takes its settings from the flow's environment."""

import hashlib
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

SYN_DIR = Path(__file__).resolve().parent
AUTO_NUMBER = re.compile(r"\$(\d+)")
# Peak memory of a module run against the size of its RTLIL text, from ABC on
# dvr_chest_smooth (330 kB, 650 MB) and a QR step of dvr_mimo_prep (1.2 MB, 4.7 GB)
MEMORY_PER_BYTE = 4000
running = {"jobs": 0, "reserved": 0, "waiting": {}}
running_lock = threading.Lock()


class SynthError(Exception):
    pass


def parse_rtlil(path):
    """Modules of an RTLIL file as name -> (attribute lines, body lines)."""
    modules = {}
    attributes = []
    current = None
    for line in path.read_text().split("\n"):
        if current is None:
            if line.startswith("attribute "):
                attributes.append(line)
            elif line.startswith("module "):
                current = (line.split()[1], attributes, [])
                attributes = []
            elif line.strip() and not line.startswith(("#", "autoidx")):
                raise SynthError(f"unexpected line in {path}: {line[:80]}")
        elif line == "end":
            modules[current[0]] = (current[1], current[2])
            current = None
        else:
            current[2].append(line)
    if current is not None:
        raise SynthError(f"module {current[0]} of {path} has no end")
    return modules


def children(body, design):
    """Submodule instances of a module body as (line index, type, instance)."""
    found = []
    for index, line in enumerate(body):
        if line.startswith("  cell "):
            kind, instance = line[7:].split(" ", 1)
            if kind in design:
                found.append((index, kind, instance))
    return found


def normalized(attributes, body, child_key):
    """Module text with submodule types replaced by their keys and the
    numbers of automatic names renumbered in order of appearance, so that
    two instances of one module elaborated apart compare equal."""
    numbers = {}

    def renumber(match):
        return "$" + str(numbers.setdefault(match.group(1), len(numbers)))

    out = []
    for line in attributes + body:
        if line.startswith("  cell "):
            kind, rest = line[7:].split(" ", 1)
            line = "  cell " + child_key.get(kind, kind) + " " + rest
        head, quote, tail = line.partition('"')
        out.append(AUTO_NUMBER.sub(renumber, head) + quote + tail)
    return "\n".join(out)


def unit_kind(name):
    return name.lstrip("\\").split("$", 1)[0]


def split_design(canonical, top):
    """Unique modules below top in bottom-up order, with their texts rewritten
    to instantiate the unique modules, and the black boxes of the library."""
    modules = parse_rtlil(canonical)
    boxes = ("attribute \\blackbox 1", "attribute \\whitebox 1")
    library = {name: mod for name, mod in modules.items() if any(box in mod[0] for box in boxes)}
    design = {name: mod for name, mod in modules.items() if name not in library}
    top_name = "\\" + top
    if top_name not in design:
        raise SynthError(f"top {top} not in {canonical}")

    order = []
    seen = set()

    def visit(name):
        if name in seen:
            return
        seen.add(name)
        for _, kind, _ in children(design[name][1], design):
            visit(kind)
        order.append(name)

    sys.setrecursionlimit(10000)
    visit(top_name)

    key = {}
    unique = {}
    counts = {}
    rename = {}
    for name in order:
        attributes, body = design[name]
        text = normalized(attributes, body, key)
        digest = hashlib.sha256(text.encode()).hexdigest()
        key[name] = digest
        if digest not in unique:
            if name == top_name:
                new = top_name
            else:
                kind = unit_kind(name)
                counts[kind] = counts.get(kind, 0) + 1
                new = f"\\{kind}__{counts[kind] - 1}"
            unique[digest] = {"name": new, "source": name, "instances_of": []}
        unique[digest]["instances_of"].append(name)
        rename[name] = unique[digest]["name"]

    result = []
    for digest, entry in unique.items():
        attributes, body = design[entry["source"]]
        body = list(body)
        submodules = {}
        for index, kind, instance in children(body, design):
            body[index] = f"  cell {rename[kind]} {instance}"
            submodules[instance] = rename[kind]
        entry.update(attributes=attributes, body=body, submodules=submodules, kind=unit_kind(entry["source"]))
        result.append(entry)
    return result, library


def port_stub(name, body):
    ports = [line for line in body if line.startswith("  wire ") and re.search(r" (input|output|inout) \d+ ", line)]
    return ["attribute \\blackbox 1", f"module {name}", *ports, "end"]


def settings_key():
    """What besides its own text decides the netlist of a module."""
    parts = [(SYN_DIR / "synth_module.tcl").read_text()]
    abc = os.environ.get("DVR_SYN_ABC_SCRIPT", "")
    if abc:
        parts.append(Path(abc).read_text())
    for name in ("ABC_AREA", "LIB_FILES", "DONT_USE_CELLS", "DFF_LIB_FILE", "LATCH_MAP_FILE", "ADDER_MAP_FILE",
                 "TIEHI_CELL_AND_PORT", "TIELO_CELL_AND_PORT", "MIN_BUF_CELL_AND_PORTS", "SYNTH_INSBUF",
                 "ABC_DRIVER_CELL", "ABC_LOAD_IN_FF"):
        parts.append(f"{name}={os.environ.get(name, '')}")
    return "\n".join(parts)


def write_inputs(work, modules, library):
    lines = []
    for name, (attributes, body) in library.items():
        lines += [*attributes, f"module {name}", *body, "end"]
    stubs_of = {}
    for entry in modules:
        stubs_of[entry["name"]] = port_stub(entry["name"], entry["body"])
        lines += stubs_of[entry["name"]]
    stubs = work / "stubs.il"
    stubs.write_text("\n".join(lines) + "\n")
    settings = settings_key()
    for entry in modules:
        text = "\n".join([*entry["attributes"], f"module {entry['name']}", *entry["body"], "end"]) + "\n"
        below = sorted(set(entry["submodules"].values()))
        key = hashlib.sha256("\n".join([text, settings, *("\n".join(stubs_of[kind]) for kind in below)]).encode())
        folder = work / f"{entry['name'].lstrip(chr(92))}.{key.hexdigest()[:16]}"
        entry["folder"] = folder
        entry["reuse"] = (folder / "done").is_file()
        if entry["reuse"]:
            continue
        if folder.exists():
            shutil.rmtree(folder)
        folder.mkdir(parents=True)
        (folder / "module.il").write_text(text)
    return stubs


def run_module(index, entry, stubs, reuse):
    folder = entry["folder"]
    if reuse and entry["reuse"]:
        return None
    for name in ("done", "netlist.v", "stat.json", "mul.json", "mem.json"):
        (folder / name).unlink(missing_ok=True)
    env = dict(os.environ)
    env.update(
        DVR_SYN_MODULE=entry["name"].lstrip("\\"),
        DVR_SYN_DIR=str(folder),
        DVR_SYN_STUBS=str(stubs),
        OBJECTS_DIR=str(folder),
    )
    command = [os.environ.get("YOSYS_EXE", "yosys"), "-q", "-l", str(folder / "synth.log"), "-c", str(SYN_DIR / "synth_module.tcl")]
    # CPU time and peak memory, ABC included
    command = ["/usr/bin/time", "-o", str(folder / "time.txt"), "-f", "%e %U %S %M"] + command
    # The same run again by hand, for debugging
    script = [f"export {key}={shlex.quote(value)}" for key, value in sorted(env.items()) if re.match(r"^\w+$", key)]
    (folder / "rerun.sh").write_text("\n".join(script + [shlex.join(command)]) + "\n")
    need = (folder / "module.il").stat().st_size * MEMORY_PER_BYTE
    admit(index, need)
    start = time.time()
    try:
        done = run_attempts(entry, command, env)
    finally:
        with running_lock:
            running["jobs"] -= 1
            running["reserved"] -= need if need >= 1 << 30 else 0
    seconds = time.time() - start
    if done.returncode != 0:
        raise SynthError(f"{entry['name']} failed after {seconds:.0f} s, see {folder / 'synth.log'}: {done.stderr[-500:]}")
    for output in ("netlist.v", "stat.json", "mul.json", "mem.json"):
        if not (folder / output).is_file():
            raise SynthError(f"{entry['name']} wrote no {output}")
    (folder / "done").write_text(f"{seconds:.1f}\n")
    return seconds


def available_memory():
    found = re.search(r"^MemAvailable:\s+(\d+) kB", Path("/proc/meminfo").read_text(), re.M)
    return int(found.group(1)) * 1024 if found else None


def job_limit():
    """Runs at a time, NUM_CORES unless a number was written to the jobs file
    of the work folder while the step runs."""
    try:
        return int(running["jobs_file"].read_text())
    except (OSError, ValueError):
        return running["cores"]


def admit(index, need):
    """Wait for a free slot, taken in the order of the queue, and for the
    memory a large run is expected to take on top of what the other large runs
    of ours will take. A shared machine otherwise kills the larger runs for
    lack of memory. Runs expected below 1 GB and the only run of ours start
    without that check, and a run waiting for memory lets the next ones pass."""

    def fits(need):
        if need < 1 << 30 or running["jobs"] == 0:
            return True
        free = available_memory()
        return free is None or free >= need + running["reserved"]

    with running_lock:
        running["waiting"][index] = need
    while True:
        with running_lock:
            if running["jobs"] < job_limit() and fits(need):
                ahead = [other for other in running["waiting"] if other < index and fits(running["waiting"][other])]
                if not ahead:
                    del running["waiting"][index]
                    running["jobs"] += 1
                    running["reserved"] += need if need >= 1 << 30 else 0
                    return
        time.sleep(2)


def run_attempts(entry, command, env):
    folder = entry["folder"]
    # A run whose Yosys or ABC process was killed from outside (out of memory
    # on a shared machine) is started again, at most twice
    for attempt in range(3):
        done = subprocess.run(command, env=env, stdout=subprocess.DEVNULL, stderr=subprocess.PIPE, text=True)
        killed = -done.returncode if done.returncode < 0 else 0
        if done.returncode > 0:
            found = re.search(r"ABC failed with status (9|15)\b", (folder / "synth.log").read_text()[-2000:])
            killed = int(found.group(1)) if found else 0
        if not killed or attempt == 2:
            break
        print(f"synth: {entry['name'].lstrip(chr(92))} killed by signal {killed}, started again", flush=True)
    return done


def usage(entry):
    """Wall and CPU seconds and peak memory in MB of the run of one module."""
    wall, user, system, memory = (entry["folder"] / "time.txt").read_text().strip().split("\n")[-1].split()
    return {"wall": float(wall), "cpu": round(float(user) + float(system), 1), "memory": int(memory) // 1024}


def module_figures(entry):
    folder = entry["folder"]
    name = entry["name"]
    stat = json.loads((folder / "stat.json").read_text())["modules"]
    if name not in stat:
        raise SynthError(f"no statistics for {name}")
    figures = stat[name]
    cells = {kind.lstrip("\\"): count for kind, count in figures["num_cells_by_type"].items()}
    for submodule in set(entry["submodules"].values()):
        cells.pop(submodule.lstrip("\\"), None)
    if "area" not in figures:
        raise SynthError(f"no area for {name}")
    muls = []
    for module in json.loads((folder / "mul.json").read_text())["modules"].values():
        for cell in module["cells"].values():
            parameters = cell["parameters"]
            muls.append(
                [
                    int(parameters["A_WIDTH"], 2),
                    int(parameters["B_WIDTH"], 2),
                    int(parameters["Y_WIDTH"], 2),
                    int(parameters["A_SIGNED"], 2) and int(parameters["B_SIGNED"], 2),
                ]
            )
    return {
        "kind": entry["kind"],
        "cells": cells,
        "area": figures["area"],
        "submodules": {instance.lstrip("\\"): kind.lstrip("\\") for instance, kind in entry["submodules"].items()},
        "multipliers": muls,
        "elaborated_as": [source.lstrip("\\") for source in entry["instances_of"]],
    }


def main():
    env = os.environ
    top = env["DESIGN_NAME"]
    results = Path(env["RESULTS_DIR"])
    reports = Path(env["REPORTS_DIR"])
    work = Path(env["OBJECTS_DIR"]) / "modules"
    jobs = int(env.get("NUM_CORES", "1"))
    reuse = env.get("SYN_REUSE", "0") == "1"
    running.update(cores=jobs, jobs_file=work / "jobs")
    work.mkdir(parents=True, exist_ok=True)
    reports.mkdir(parents=True, exist_ok=True)

    start = time.time()
    modules, library = split_design(results / "1_1_yosys_canonicalize.rtlil", top)
    stubs = write_inputs(work, modules, library)
    elaborated = sum(len(entry["instances_of"]) for entry in modules)
    reused = sum(entry["reuse"] for entry in modules) if reuse else 0
    print(f"synth: {elaborated} modules, {len(modules)} unique, {reused} reused, {jobs} at a time", flush=True)

    # Largest first, so that the long runs start early
    order = sorted(modules, key=lambda entry: -(entry["folder"] / "module.il").stat().st_size)
    failures = []
    seconds = {}
    with ThreadPoolExecutor(max_workers=max(jobs, 16)) as pool:
        futures = {pool.submit(run_module, index, entry, stubs, reuse): entry for index, entry in enumerate(order)}
        for future in as_completed(futures):
            entry = futures[future]
            try:
                result = future.result()
                if result is None:
                    continue
                seconds[entry["name"]] = result
                print(f"synth: {entry['name'].lstrip(chr(92))} {result:.0f} s", flush=True)
            except SynthError as error:
                failures.append(str(error))
    if failures:
        for failure in failures:
            print("synth: " + failure, file=sys.stderr)
        return 1

    # Netlist, memories and figures of the whole design
    with open(results / "1_2_yosys.v", "w") as netlist:
        for entry in modules:
            netlist.write((entry["folder"] / "netlist.v").read_text())
    memories = {"modules": {}}
    for entry in modules:
        memories["modules"].update(json.loads((entry["folder"] / "mem.json").read_text())["modules"])
    (results / "mem.json").write_text(json.dumps(memories))
    shutil.copy(env["SDC_FILE"], results / "1_synth.sdc")

    hierarchy = {
        "top": top,
        "modules": {entry["name"].lstrip("\\"): module_figures(entry) for entry in modules},
        "runs": {entry["name"].lstrip(chr(92)): usage(entry) for entry in modules},
        "reused": sorted(entry["name"].lstrip(chr(92)) for entry in modules if reuse and entry["reuse"]),
    }
    (reports / "synth_hier.json").write_text(json.dumps(hierarchy, indent=1))
    print(f"synth: {top} done in {time.time() - start:.0f} s", flush=True)
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except SynthError as error:
        print(f"synth: {error}", file=sys.stderr)
        sys.exit(1)
