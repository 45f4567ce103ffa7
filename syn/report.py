#!/usr/bin/env python3
"""Summary of the synthesis and timing reports, one line per design."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
MACRO_MIN_BITS = 4096


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def synth_stat(work, name):
    return read(work / "reports" / PLATFORM / name / "base" / "synth_stat.txt")


def synth_figures(work, name):
    text = synth_stat(work, name)
    # A hierarchical netlist lists every module and then the totals, which
    # follow the design hierarchy header
    totals = text.split("=== design hierarchy ===", 1)[-1]
    cells = {}
    for count, kind in re.findall(r"^\s+(\d+)\s+\S+\s+((?:sg13g2|RM_IHPSG13)\w+)\s*$", totals, re.M):
        cells[kind] = cells.get(kind, 0) + int(count)
    area = re.search(r"Chip area for top module '\\?" + name + r"':\s*([\d.]+)", text) or re.search(
        r"Chip area for module '\\?" + name + r"':\s*([\d.]+)", text
    )
    if not cells or not area:
        raise ReportError(f"no cell table or area for {name}")
    flops = sum(n for kind, n in cells.items() if re.match(r"sg13g2_(s?df|dl[hl])", kind))
    macros = {kind: n for kind, n in cells.items() if kind.startswith("RM_IHPSG13")}
    return {
        "cells": sum(cells.values()),
        "area": float(area.group(1)),
        "flops": flops,
        "macros": macros,
    }


def unit_figures(work, name):
    """Cells, area and worst setup slack of each unit directly below the top
    of a hierarchical netlist, over the instances of one module, as (module,
    instances, cells, area, slack). A flat netlist has no units."""
    text = synth_stat(work, name)
    if "=== design hierarchy ===" not in text:
        return []
    listing = text.split("=== design hierarchy ===", 1)[1].split("+----------Count", 2)[1]
    entries = []
    for count, area, module in re.findall(r"^\s+(\d+)\s+([\d.E+-]+)\s+(\S+)\s*$", listing, re.M):
        kind, _, path = module.partition("$")
        if path:
            entries.append((kind, path, int(count), 0.0 if area == "-" else float(area)))
    slacks = unit_slacks(work, name)
    units = {}
    for kind, path, count, area in entries:
        if any(path.startswith(other + ".") for _, other, _, _ in entries):
            continue
        instance = path.split(".", 1)[1]
        instances, cells, total, slack = units.get(kind, (0, 0, 0.0, None))
        if instance in slacks:
            slack = slacks[instance] if slack is None else min(slack, slacks[instance])
        units[kind] = (instances + 1, cells + count, total + area, slack)
    if not units:
        raise ReportError(f"no units in the hierarchy of {name}")
    return sorted(((kind, *figures) for kind, figures in units.items()), key=lambda row: -row[3])


def unit_slacks(work, name):
    """Worst setup slack at the slow corner of the endpoints in each instance
    below the top, where the timing script was asked for it."""
    text = read(work / "sta" / f"{name}.txt")
    part = text.split("setup per unit, slow corner\n", 1)
    if len(part) < 2:
        return {}
    found = re.findall(r"^(\S+)\s+(-?[\d.]+)\s*$", part[1], re.M)
    return {unit.replace("\\", ""): float(slack) for unit, slack in found}


def flop_memories(work, name):
    """Addressed memories left to flops or logic, as (cell, bits, rom). Arrays
    whose ports all have fixed indices are pipeline registers and are left out."""
    data = json.loads(read(work / "results" / PLATFORM / name / "base" / "mem.json"))
    found = []
    for module in data["modules"].values():
        for cell, info in module["cells"].items():
            if info["type"] != "$mem_v2":
                continue
            ports = info["connections"]
            addresses = ports.get("RD_ADDR", []) + ports.get("WR_ADDR", [])
            if all(bit in ("0", "1") for bit in addresses):
                continue
            width = int(info["parameters"]["WIDTH"], 2)
            size = int(info["parameters"]["SIZE"], 2)
            rom = int(info["parameters"]["WR_PORTS"], 2) == 0
            found.append((cell, width * size, rom))
    return found


def timing(work, name):
    """Worst setup path at the slow corner and worst hold slack at the fast one."""
    text = read(work / "sta" / f"{name}.txt")
    figures = []
    for section in ("setup, slow corner", "hold, fast corner"):
        part = text.split(section + "\n", 1)
        path = re.search(
            r"Startpoint: (\S+).*?\nEndpoint: (\S+).*?\n\s*(-?[\d.]+)\s+slack \(", part[-1], re.S
        )
        if len(part) < 2 or not path:
            raise ReportError(f"no {section} path for {name}")
        figures.append((float(path.group(3)), path.group(1), path.group(2)))
    (setup, start, end), (hold, _, _) = figures
    return setup, hold, start, end


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--units", action="store_true", help="also list the units of a hierarchical netlist")
    parser.add_argument("designs", nargs="+")
    args = parser.parse_args()

    rows = []
    errors = []
    notes = []
    for name in args.designs:
        try:
            figures = synth_figures(args.work, name)
            memories = flop_memories(args.work, name)
            setup, hold, start, end = timing(args.work, name)
        except ReportError as error:
            errors.append(f"{name}: {error}")
            continue
        for cell, bits, rom in memories:
            if bits <= MACRO_MIN_BITS:
                continue
            if rom:
                notes.append(f"{name}: ROM {cell} of {bits} bits is built from logic")
            else:
                errors.append(f"{name}: memory {cell} of {bits} bits is built from flops")
        macros = " ".join(f"{n}x{kind[11:].split('_c')[0]}" for kind, n in figures["macros"].items())
        rows.append((name, figures, macros or "-", setup, hold, start, end))

    header = ("design", "cells", "area um2", "flops", "macros", "setup slow", "hold fast", "worst path")
    print("{:<16} {:>8} {:>12} {:>7}  {:<22} {:>10} {:>9}  {}".format(*header))
    for name, figures, macros, setup, hold, start, end in rows:
        print(
            f"{name:<16} {figures['cells']:>8} {figures['area']:>12.0f} {figures['flops']:>7}  "
            f"{macros:<22} {setup:>10.3f} {hold:>9.3f}  {start} -> {end}"
        )
    failing = [row[0] for row in rows if row[3] < 0 or row[4] < 0]
    if failing:
        print("negative slack: " + " ".join(failing))
    if args.units:
        for name, *_ in rows:
            try:
                units = unit_figures(args.work, name)
            except ReportError as error:
                errors.append(f"{name}: {error}")
                continue
            if not units:
                continue
            print(f"\nunits of {name}")
            print("{:<24} {:>9} {:>8} {:>12} {:>10}".format("module", "instances", "cells", "area um2", "setup slow"))
            for kind, instances, cells, area, slack in units:
                shown = "-" if slack is None else f"{slack:.3f}"
                print(f"{kind:<24} {instances:>9} {cells:>8} {area:>12.0f} {shown:>10}")
    for note in notes:
        print("note: " + note)
    for error in errors:
        print("error: " + error)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
