#!/usr/bin/env python3
"""Checks that no flush input reaches the deinterleaver's or the demapper's ready in the same cycle."""

import json
import re
import subprocess
import sys
import tempfile
from collections import deque
from pathlib import Path

ROOT = Path(__file__).resolve().parents[3]

# Unit, ready output, an input that its cone must hold (so an empty walk fails)
CHECKS = [
    ("dvr_deint", "llr.ready", "llr.tag"),
    ("dvr_demap", "soft_in.ready", "llr_out.ready"),
]
FLUSH_INPUTS = ("pkt.flush_valid", "pkt.flush_tag")

SEQUENTIAL = re.compile(r"^\$_?(.*dff.*|.*DFF.*|.*dlatch.*|.*DLATCH.*|sr|SR_.*|ff)$")
SINKS = {"$memwr", "$memwr_v2", "$meminit", "$meminit_v2", "$check", "$print", "$assert",
         "$assume", "$cover"}


class ConeError(Exception):
    pass


def netlist(unit, work):
    """Flattened netlist of one unit after proc, from Yosys with slang."""
    out = work / f"{unit}.json"
    log = work / f"{unit}.yosys.log"
    script = (f"read_slang --allow-toplevel-iface-ports -F {ROOT / 'rtl' / 'dvr_files.f'} --top {unit}; "
              f"hierarchy -check -top {unit}; proc; flatten; opt_clean; techmap; opt_clean; "
              f"write_json {out}")
    try:
        proc = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script], cwd=ROOT,
                              capture_output=True, text=True, timeout=600)
    except (OSError, subprocess.TimeoutExpired) as error:
        raise ConeError(f"{unit}: yosys did not run: {error}")
    if proc.returncode != 0 or not out.exists():
        raise ConeError(f"{unit}: yosys failed, see {log}\n{proc.stderr[-2000:]}")
    modules = json.loads(out.read_text())["modules"]
    if unit not in modules:
        raise ConeError(f"{unit}: not in the netlist")
    return modules[unit]


def param_bit(cell, name, index=0):
    value = cell["parameters"].get(name)
    if value is None:
        raise ConeError(f"cell of type {cell['type']} has no parameter {name}")
    if isinstance(value, int):
        return (value >> index) & 1
    return int(value[len(value) - 1 - index]) if index < len(value) else 0


def cell_arcs(name, cell):
    """Input bits to output bits of one cell in the same cycle, as (inputs, outputs) pairs."""
    kind = cell["type"]
    ports = cell["connections"]
    if kind in SINKS:
        return []
    if SEQUENTIAL.match(kind):
        return []
    if kind in ("$memrd", "$memrd_v2"):
        if param_bit(cell, "CLK_ENABLE"):
            return []
        return [(ports["ADDR"] + ports.get("EN", []), ports["DATA"])]
    if kind in ("$mem", "$mem_v2"):
        raise ConeError(f"memory cell {name} is not split into ports")
    if not kind.startswith("$"):
        raise ConeError(f"cell {name} of type {kind} was not flattened")
    directions = cell.get("port_directions")
    if not directions:
        raise ConeError(f"cell {name} of type {kind} has no port directions")
    inputs = [b for port, bits in ports.items() if directions.get(port) == "input" for b in bits]
    outputs = [b for port, bits in ports.items() if directions.get(port) == "output" for b in bits]
    return [(inputs, outputs)]


def cone_inputs(module, output):
    """Input ports whose bits reach the output port's bits through logic alone, each with a path."""
    ports = module["ports"]
    if output not in ports or ports[output]["direction"] != "output":
        raise ConeError(f"no output port {output}")
    source_of = {}
    for port, info in ports.items():
        if info["direction"] == "input":
            for index, bit in enumerate(info["bits"]):
                source_of[bit] = f"{port}[{index}]"
    drivers = {}
    for name, cell in module["cells"].items():
        for inputs, outputs in cell_arcs(name, cell):
            for bit in outputs:
                if isinstance(bit, int):
                    drivers.setdefault(bit, []).append((name, inputs))

    found = {}
    came_from = {}
    start = [b for b in ports[output]["bits"] if isinstance(b, int)]
    queue = deque(start)
    seen = set(start)
    while queue:
        bit = queue.popleft()
        if bit in source_of:
            port = source_of[bit].split("[")[0]
            if port not in found:
                path = [source_of[bit]]
                step = bit
                while step in came_from:
                    cell, step = came_from[step]
                    path.append(cell)
                path.append(output)
                found[port] = path
        for cell, inputs in drivers.get(bit, []):
            for source in inputs:
                if isinstance(source, int) and source not in seen:
                    seen.add(source)
                    came_from[source] = (cell, bit)
                    queue.append(source)
    return found


def check(work):
    """Prints each unit's cone and returns the number of failures."""
    failures = 0
    work.mkdir(parents=True, exist_ok=True)
    for unit, output, expected in CHECKS:
        try:
            found = cone_inputs(netlist(unit, work), output)
        except ConeError as error:
            print(f"FAIL {unit}: {error}")
            failures += 1
            continue
        print(f"{unit} {output} cone inputs: {' '.join(sorted(found)) or 'none'}")
        if expected not in found:
            print(f"FAIL {unit}: {expected} missing from the cone of {output}, so the walk is broken")
            failures += 1
        for port in FLUSH_INPUTS:
            if port in found:
                print(f"FAIL {unit}: {port} reaches {output} in the same cycle through "
                      + " <- ".join(reversed(found[port])))
                failures += 1
    print("ready cones: " + ("clean" if failures == 0 else f"{failures} failures"), flush=True)
    return failures


def main():
    if len(sys.argv) > 1:
        return 1 if check(Path(sys.argv[1])) else 0
    with tempfile.TemporaryDirectory() as temp:
        return 1 if check(Path(temp)) else 0


if __name__ == "__main__":
    sys.exit(main())
