#!/usr/bin/env python3
"""Gate-level runs of a netlist from make synth: one top_e2e scenario in
Verilator and the reset from an unknown state in Icarus."""

import argparse
import os
import re
import subprocess
import sys
import time
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
GATE = ROOT / "dv" / "gate"
TOP_E2E = ROOT / "dv" / "tb" / "top_e2e"
PLATFORM = "ihp-sg13g2"
PARAMETERS = {"dvr_rx": (4, 4), "dvr_rx_small": (2, 2)}


class GateError(Exception):
    pass


def run(command, log, timeout):
    """Runs one step, logged, and gives its wall time in seconds."""
    start = time.time()
    with open(log, "w") as out:
        out.write("$ " + " ".join(str(word) for word in command) + "\n")
        out.flush()
        try:
            done = subprocess.run(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT, timeout=timeout)
        except subprocess.TimeoutExpired:
            raise GateError(f"timed out after {timeout} s, see {log}")
    if done.returncode != 0:
        raise GateError(f"exit status {done.returncode}, see {log}")
    return time.time() - start


def passed(log):
    text = log.read_text(errors="replace")
    if "TEST FAILED" in text or not re.search(r"^TEST PASSED", text, re.M):
        raise GateError(f"no TEST PASSED line, see {log}")


def sram_models(netlist):
    """The PDK's own models of the macros the netlist places, and their cores."""
    folder = Path(os.environ["PDK_ROOT"]) / PLATFORM / "libs.ref" / "sg13g2_sram" / "verilog"
    macros = sorted(set(re.findall(r"^\s*(RM_IHPSG13_\w+)\s", netlist.read_text(), re.M)))
    files = [folder / f"{macro}.v" for macro in macros]
    files += sorted(folder.glob("RM_IHPSG13_2P_core_behavioral*.v"))
    files += sorted(folder.glob("RM_IHPSG13_1P_core_behavioral*.v"))
    for path in files:
        if not path.is_file():
            raise GateError(f"missing SRAM model {path}")
    return macros, files


def flat_netlist(netlist, macros, work):
    """The netlist flattened onto the cell functions of the PDK's Liberty, for
    Verilator, which cannot read the user primitives of the cells' own models."""
    library = Path(os.environ["PDK_ROOT"]) / PLATFORM / "libs.ref"
    cells = library / "sg13g2_stdcell" / "lib" / "sg13g2_stdcell_typ_1p20V_25C.lib"
    boxes = [library / "sg13g2_sram" / "lib" / f"{macro}_typ_1p20V_25C.lib" for macro in macros]
    flat = work / "netlist_flat.v"
    script = "; ".join(
        [f"read_liberty -ignore_miss_func {cells}"]
        + [f"read_liberty -lib {box}" for box in boxes]
        + [f"read_verilog {netlist}", "hierarchy -check -top dvr_rx", "flatten", "hierarchy -top dvr_rx",
           f"write_verilog -noattr {flat}"]
    )
    seconds = run(["yosys", "-q", "-p", script], work / "flatten.log", 3600)
    return flat, seconds


def e2e(args, netlist, macros, models, work):
    chains, streams = PARAMETERS[args.top]
    work.mkdir(exist_ok=True)
    flat, flatten_seconds = flat_netlist(netlist, macros, work)
    obj = work / "obj"
    build = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "-Wno-PINNOTFOUND", "--x-assign", "unique", "--x-initial", "unique", "-j", str(args.jobs),
        "--output-split", "20000", "--output-split-cfuncs", "500", "-DDVR_GATE", "-DFUNCTIONAL",
        "--Mdir", obj, "--top-module", "tb_top_e2e", "-o", "sim",
        f"-GNUM_CHAINS={chains}", f"-GNUM_STREAMS={streams}",
        "-f", GATE / "gate_e2e.f", flat, *models,
    ]
    build_seconds = run(["/usr/bin/time", "-f", "peak memory %M kB", *build], work / "build.log", 4 * 3600)

    case = work / args.scenario
    case.mkdir(exist_ok=True)
    settings = [f"scenario={args.scenario}", f"chains={chains}", f"streams={streams}"]
    run([sys.executable, TOP_E2E / "gen.py", case, *settings], work / "gen.log", 900)
    log = case / "log.txt"
    sim_seconds = run([obj / "sim", f"+outdir={case}", "+verilator+rand+reset+2", "+verilator+seed+1",
                       *("+" + setting for setting in settings)], log, 4 * 3600)
    passed(log)
    return f"flattened in {flatten_seconds:.0f} s, built in {build_seconds:.0f} s, ran in {sim_seconds:.0f} s"


def reset(args, netlist, models, work):
    chains, _ = PARAMETERS[args.top]
    work.mkdir(exist_ok=True)
    cells = Path(os.environ["PDK_ROOT"]) / PLATFORM / "libs.ref" / "sg13g2_stdcell" / "verilog"
    image = work / "reset.vvp"
    build = ["iverilog", "-g2012", "-gno-specify", "-DFUNCTIONAL", "-s", "tb_gate_reset",
             f"-Ptb_gate_reset.NUM_CHAINS={chains}", "-o", image, cells / "sg13g2_stdcell.v",
             cells / "sg13g2_udp.v", *models, netlist, GATE / "tb_gate_reset.sv"]
    build_seconds = run(build, work / "reset_build.log", 3600)
    log = work / "reset.log"
    sim_seconds = run(["vvp", "-n", image], log, 3600)
    passed(log)
    return f"built in {build_seconds:.0f} s, ran in {sim_seconds:.0f} s"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, required=True, help="work folder of make synth")
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--top", default="dvr_rx_small", choices=sorted(PARAMETERS))
    parser.add_argument("--scenario", default="smoke")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("steps", nargs="*", default=["e2e", "reset"])
    args = parser.parse_args()

    netlist = args.work / "results" / PLATFORM / args.top / "base" / "1_2_yosys.v"
    if not netlist.is_file():
        print(f"gate: no netlist {netlist}, run make synth SYN_TOPS={args.top} first")
        return 1
    work = (args.build / args.top).resolve()
    work.mkdir(parents=True, exist_ok=True)

    failures = 0
    try:
        macros, models = sram_models(netlist)
        ports = re.search(r"^\s*input\s+\[(\d+):0\]\s+adc_valid;", netlist.read_text(), re.M)
        if not ports or int(ports.group(1)) + 1 != PARAMETERS[args.top][0]:
            raise GateError(f"adc_valid of {netlist} does not match {args.top}")
    except GateError as error:
        print(f"gate: {error}")
        return 1
    for step in args.steps:
        try:
            if step == "e2e":
                figures = e2e(args, netlist, macros, models, work / "e2e")
                name = f"top_e2e.{args.scenario}"
            elif step == "reset":
                figures = reset(args, netlist, models, work / "reset")
                name = "reset from X"
            else:
                raise GateError(f"unknown step {step}")
            print(f"PASS  {args.top} {name}: {figures}", flush=True)
        except GateError as error:
            failures += 1
            print(f"FAIL  {args.top} {step}: {error}", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
