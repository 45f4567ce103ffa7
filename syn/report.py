#!/usr/bin/env python3
"""Summary of the synthesis and timing reports of each design and of the
units inside it."""

import argparse
import json
import re
import sys
from pathlib import Path

PLATFORM = "ihp-sg13g2"
MACRO_MIN_BITS = 4096
BUFFER = re.compile(r"sg13g2_buf_\d+$")
FLOP = re.compile(r"sg13g2_s?df")
LATCH = re.compile(r"sg13g2_dl[hl]")
MACRO = "RM_IHPSG13"
# Area budget of the large build, counted on the netlist that was timed, which
# carries the buffering and hold repair that layout needs
BUDGET_DESIGN = "dvr_rx"
BUDGET_CELLS = 2_000_000
BUDGET_AREA_MM2 = 25.0
CORNERS = (("setup", "slow"), ("setup", "fast"), ("hold", "slow"), ("hold", "fast"))


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return path.read_text()


def hierarchy(work, name):
    text = read(work / "reports" / PLATFORM / name / "base" / "synth_hier.json")
    data = json.loads(text)
    if not data.get("modules") or data["top"] not in data["modules"]:
        raise ReportError(f"no modules in the hierarchy of {name}")
    return data


def totals(modules, module, memo=None):
    """Leaf cells by type, area and multipliers of one module with everything below it."""
    memo = {} if memo is None else memo
    if module in memo:
        return memo[module]
    entry = modules[module]
    cells = dict(entry["cells"])
    area = entry["area"]
    multipliers = list(entry["multipliers"])
    for kind in entry["submodules"].values():
        if kind not in modules:
            raise ReportError(f"submodule {kind} of {module} was not synthesized")
        below = totals(modules, kind, memo)
        for cell, count in below["cells"].items():
            cells[cell] = cells.get(cell, 0) + count
        area += below["area"]
        multipliers += below["multipliers"]
    memo[module] = {"cells": cells, "area": area, "multipliers": multipliers}
    return memo[module]


def figures(total):
    cells = total["cells"]
    count = sum(cells.values())
    buffers = sum(n for kind, n in cells.items() if BUFFER.match(kind))
    macros = {}
    for kind, n in cells.items():
        if kind.startswith(MACRO):
            short = kind[len(MACRO) + 1 :].split("_c")[0]
            macros[short] = macros.get(short, 0) + n
    return {
        "cells": count,
        "buffers": buffers,
        "area": total["area"],
        "flops": sum(n for kind, n in cells.items() if FLOP.match(kind)),
        "latches": sum(n for kind, n in cells.items() if LATCH.match(kind)),
        "macros": " ".join(f"{n}x{kind}" for kind, n in sorted(macros.items())) or "-",
        "multipliers": total["multipliers"],
    }


def sections(text, title):
    part = text.split(title + "\n", 1)
    return part[1] if len(part) == 2 else None


def cell_usage(text, title):
    part = sections(text, title)
    found = part and re.search(r"^\s+Total\s+(\d+)\s+([\d.]+)", part, re.M)
    if not found:
        raise ReportError(f"no cell usage after '{title}'")
    table = part.split("Total", 1)[0]
    buffers = sum(int(count) for count in re.findall(r"^\s+[\w ]*Buffer\s+(\d+)", table, re.M))
    return int(found.group(1)), buffers, float(found.group(2))


def timing(work, name):
    """Worst slack of setup and hold at both corners, cell counts of the
    timed netlist and the worst setup path at the slow corner."""
    text = read(work / "sta" / f"{name}.txt")
    slacks = {}
    worst = None
    for check, corner in CORNERS:
        part = sections(text, f"{check}, {corner} corner")
        path = part and re.search(r"Startpoint: (\S+).*?\nEndpoint: (\S+).*?\n\s*(-?[\d.]+)\s+slack \(", part, re.S)
        if not path:
            raise ReportError(f"no {check} path at the {corner} corner for {name}")
        slacks[(check, corner)] = float(path.group(3))
        if (check, corner) == ("setup", "slow"):
            worst = f"{path.group(1)} -> {path.group(2)}"
    titles = ("synthesized", "without buffers", "rebuffered", "hold repaired")
    usage = {title: cell_usage(text, f"cells, {title}") for title in titles}
    return slacks, usage, worst


def unit_slacks(work, name, check, corner):
    """Worst slack of the endpoints in each instance below the top."""
    text = read(work / "sta" / f"{name}.txt")
    part = re.search(rf"^{check} per unit, {corner} corner, (\d+) endpoints\n", text, re.M)
    if not part:
        raise ReportError(f"no {check} slack per unit at the {corner} corner for {name}")
    body = text[part.end() :]
    found = {}
    for line in body.split("\n"):
        match = re.match(r"^(\S+)\s+(-?[\d.]+)(\s+\S+ -> \S+)?\s*$", line)
        if not match:
            break
        found[match.group(1).replace("\\", "")] = float(match.group(2))
    return found


def flop_memories(work, name):
    """Addressed memories left to flops or logic, as (cell, bits, rom). Arrays
    whose ports all have fixed indices are pipeline registers and are left out."""
    data = json.loads(read(work / "results" / PLATFORM / name / "base" / "mem.json"))
    found = []
    for module, content in data["modules"].items():
        for cell, info in content["cells"].items():
            if info["type"] != "$mem_v2":
                continue
            ports = info["connections"]
            addresses = ports.get("RD_ADDR", []) + ports.get("WR_ADDR", [])
            if all(bit in ("0", "1") for bit in addresses):
                continue
            width = int(info["parameters"]["WIDTH"], 2)
            size = int(info["parameters"]["SIZE"], 2)
            rom = int(info["parameters"]["WR_PORTS"], 2) == 0
            found.append((f"{module}.{cell}", width * size, rom))
    return found


def multiplier_summary(multipliers):
    shapes = {}
    for a, b, _, _ in multipliers:
        shape = f"{max(a, b)}x{min(a, b)}"
        shapes[shape] = shapes.get(shape, 0) + 1
    ordered = sorted(shapes.items(), key=lambda item: [-int(x) for x in item[0].split("x")])
    bits = sum(a * b for a, b, _, _ in multipliers)
    return len(multipliers), bits, " ".join(f"{n}x({shape})" for shape, n in ordered) or "-"


def design_row(label, fig, slacks):
    return (
        f"{label:<28} {fig['cells']:>9} {fig['cells'] - fig['buffers']:>9} {fig['area'] / 1e6:>8.2f} "
        f"{fig['flops']:>7}  {fig['macros']:<34} "
        + " ".join("-".rjust(7) if slack is None else f"{slack:>7.3f}" for slack in slacks)
    )


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True)
    parser.add_argument("--units", action="store_true", help="also list the units below the top of each design")
    parser.add_argument("designs", nargs="+")
    args = parser.parse_args()

    errors = []
    notes = []
    header = (
        f"{'design':<28} {'cells':>9} {'no buf':>9} {'mm2':>8} {'flops':>7}  {'macros':<34} "
        f"{'s.slow':>7} {'s.fast':>7} {'h.slow':>7} {'h.fast':>7}"
    )
    print("Cells and area are those of the synthesized netlist with its few buffers, and")
    print("'no buf' leaves out the sg13g2_buf cells. 'timed' counts the netlist that was")
    print("timed, in which every buffer was removed, the nets rebuffered for fanout, slew")
    print("and capacitance and hold repaired. The area budget is checked on the timed")
    print("netlist. Slacks in ns, setup and hold at the slow and fast corners.\n")
    print(header)
    unit_tables = []
    for name in args.designs:
        try:
            data = hierarchy(args.work, name)
            modules = data["modules"]
            memo = {}
            fig = figures(totals(modules, data["top"], memo))
            slacks, usage, worst = timing(args.work, name)
            memories = flop_memories(args.work, name)
        except ReportError as error:
            errors.append(f"{name}: {error}")
            continue
        print(design_row(name, fig, [slacks[corner] for corner in CORNERS]))
        runs = data["runs"]
        longest = max(runs, key=lambda module: runs[module]["cpu"])
        print(
            f"{'':<28} {len(runs)} unique modules of {sum(len(m['elaborated_as']) for m in modules.values())}, "
            f"{len(data['reused'])} reused, CPU {sum(r['cpu'] for r in runs.values()) / 60:.1f} min in all, "
            f"longest {longest} {runs[longest]['cpu'] / 60:.1f} min, "
            f"peak memory {max(r['memory'] for r in runs.values())} MB"
        )
        count, bits, _ = multiplier_summary(fig["multipliers"])
        timed, timed_buffers, timed_area = usage["hold repaired"]
        hold_cells = timed - usage["rebuffered"][0]
        print(
            f"{'':<28} {fig['buffers']} buffers, timed {timed} cells and {timed_area / 1e6:.2f} mm2 "
            f"of which {timed_buffers} buffers ({hold_cells} from hold repair), "
            f"{count} multipliers of {bits} partial-product bits, worst setup {worst}"
        )
        if name == BUDGET_DESIGN:
            within = timed <= BUDGET_CELLS and timed_area / 1e6 <= BUDGET_AREA_MM2
            print(
                f"{'':<28} area budget {BUDGET_CELLS} cells and {BUDGET_AREA_MM2} mm2, timed netlist "
                f"{timed} cells and {timed_area / 1e6:.2f} mm2: {'met' if within else 'missed'}"
            )
            if not within:
                errors.append(f"{name}: timed netlist over the area budget")
        if fig["latches"]:
            errors.append(f"{name}: {fig['latches']} latches")
        if usage["synthesized"][0] != fig["cells"]:
            errors.append(f"{name}: {fig['cells']} cells synthesized but {usage['synthesized'][0]} timed")
        for cell, bits, rom in memories:
            if bits <= MACRO_MIN_BITS:
                continue
            if rom:
                notes.append(f"{name}: ROM {cell} of {bits} bits is built from logic")
            else:
                errors.append(f"{name}: memory {cell} of {bits} bits is built from flops")
        for check, corner in CORNERS:
            if slacks[(check, corner)] < 0:
                errors.append(f"{name}: negative {check} slack at the {corner} corner")

        top = modules[data["top"]]
        if args.units and top["submodules"]:
            try:
                setup = unit_slacks(args.work, name, "setup", "slow")
                hold = unit_slacks(args.work, name, "hold", "fast")
            except ReportError as error:
                errors.append(f"{name}: {error}")
                continue
            rows = []
            for instance, kind in top["submodules"].items():
                unit = figures(totals(modules, kind, memo))
                # A unit without flops ends no path of its own
                if unit["flops"] and (instance not in setup or instance not in hold):
                    errors.append(f"{name}: no timing endpoint in {instance}")
                rows.append((instance, modules[kind]["kind"], unit, setup.get(instance), hold.get(instance)))
            rows.sort(key=lambda row: -row[2]["area"])
            top_cells = {kind: n for kind, n in top["cells"].items()}
            unit_tables.append((name, rows, figures({"cells": top_cells, "area": top["area"], "multipliers": top["multipliers"]})))

    for name, rows, own in unit_tables:
        print(f"\nunits of {name}, setup slack at the slow corner and hold slack at the fast corner")
        print(
            f"{'instance':<28} {'cells':>9} {'no buf':>9} {'mm2':>8} {'flops':>7}  {'macros':<34} {'setup':>7} {'hold':>7}"
        )
        for instance, kind, unit, setup, hold in rows:
            print(design_row(f"{instance}", unit, [setup, hold]) + f"  {kind}")
        print(design_row("(top-level logic)", own, []))
        print(f"\nmultipliers of {name} before mapping, by unit (count, partial-product bits, shapes)")
        for instance, kind, unit, _, _ in rows:
            count, bits, shapes = multiplier_summary(unit["multipliers"])
            print(f"{instance:<28} {count:>5} {bits:>8}  {shapes}")
    print("\nmultipliers before mapping (count, partial-product bits, shapes)")
    for name in args.designs:
        try:
            data = hierarchy(args.work, name)
        except ReportError:
            continue
        count, bits, shapes = multiplier_summary(totals(data["modules"], data["top"])["multipliers"])
        print(f"{name:<28} {count:>5} {bits:>8}  {shapes}")
    for note in notes:
        print("note: " + note)
    for error in errors:
        print("error: " + error)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
