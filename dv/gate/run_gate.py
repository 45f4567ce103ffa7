#!/usr/bin/env python3
"""Gate-level runs of a netlist from make synth: the reset from an unknown
state and one top_e2e packet in Icarus, and unit benches in Verilator."""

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


def sram_folder():
    return Path(os.environ["PDK_ROOT"]) / PLATFORM / "libs.ref" / "sg13g2_sram" / "verilog"


def sram_models(netlist):
    """The PDK's own models of the macros the netlist places, and their cores."""
    folder = sram_folder()
    macros = sorted(set(re.findall(r"^\s*(RM_IHPSG13_\w+)\s", netlist.read_text(), re.M)))
    files = [folder / f"{macro}.v" for macro in macros]
    files += sorted(folder.glob("RM_IHPSG13_2P_core_behavioral*.v"))
    files += sorted(folder.glob("RM_IHPSG13_1P_core_behavioral*.v"))
    for path in files:
        if not path.is_file():
            raise GateError(f"missing SRAM model {path}")
    return files


def cell_models(work):
    """Models of the standard cells from the functions in the PDK's Liberty,
    for Verilator, which cannot read the user primitives of the cells' own
    Verilog models."""
    library = Path(os.environ["PDK_ROOT"]) / PLATFORM / "libs.ref" / "sg13g2_stdcell" / "lib"
    models = work / "sg13g2_cells.v"
    script = f"read_liberty -ignore_miss_func {library / 'sg13g2_stdcell_typ_1p20V_25C.lib'}; write_verilog -noattr {models}"
    run(["yosys", "-q", "-p", script], work / "cells.log", 600)
    return models


# Flops the packet bench can start from a power-up state, with their ports
POWER_UP_CELLS = {
    "sg13g2_dfrbpq_1": ["Q"],
    "sg13g2_dfrbpq_2": ["Q"],
    "sg13g2_dfrbp_1": ["Q", "Q_N"],
    "sg13g2_dfrbp_2": ["Q", "Q_N"],
}
SEQUENTIAL = re.compile(r"sg13g2_(df|dl[hl]|sdf|slgcp)\w*")


def power_up_cells(netlist, work):
    """The PDK's cell models with every flop starting from a random state, as in
    silicon, instead of an unknown one. The RTL resets synchronously, so no
    flop of the netlist has a reset of its own, and synthesis can feed both
    polarities of a flop's output into one AND-OR gate whose result does not
    depend on the flop. The cell models still give an unknown result there,
    so a register that the RTL overwrites can stay unknown for good."""
    cells = Path(os.environ["PDK_ROOT"]) / PLATFORM / "libs.ref" / "sg13g2_stdcell" / "verilog"
    text = (cells / "sg13g2_stdcell.v").read_text()
    placed = set(re.findall(r"^\s*(sg13g2_\w+)\s", netlist.read_text(), re.M))
    sequential = sorted(name for name in placed if SEQUENTIAL.fullmatch(name))
    others = [name for name in sequential if name not in POWER_UP_CELLS]
    if others:
        raise GateError(f"no power-up model for {' '.join(others)}")
    for name in sequential:
        outputs = POWER_UP_CELLS[name]
        model = (f"module {name} ({', '.join(outputs)}, CLK, D, RESET_B);\n"
                 f"  output {', '.join(outputs)};\n"
                 "  input CLK, D, RESET_B;\n"
                 "  reg state;\n"
                 "  initial state = $random;\n"
                 "  always @(posedge CLK or negedge RESET_B)\n"
                 "    if (!RESET_B) state <= 1'b0;\n"
                 "    else state <= D;\n"
                 "  assign Q = state;\n"
                 + ("  assign Q_N = !state;\n" if "Q_N" in outputs else "")
                 + "endmodule\n")
        text, count = re.subn(rf"^module {name} \(.*?^endmodule\n", lambda _: model, text, flags=re.M | re.S)
        if count != 1:
            raise GateError(f"{name} found {count} times in {cells / 'sg13g2_stdcell.v'}")
    models = work / "sg13g2_stdcell_power_up.v"
    models.write_text(text)
    return models


def e2e_cases(args, work):
    """Case folders of the scenario from the model, each with its gate.txt."""
    chains, streams = PARAMETERS[args.top]
    folder = work / "cases"
    folder.mkdir(parents=True, exist_ok=True)
    settings = [f"scenario={args.scenario}", f"chains={chains}", f"streams={streams}"]
    run([sys.executable, TOP_E2E / "gen.py", folder, *settings], work / "gen.log", 900)
    listed = [line.split()[0] for line in (folder / "plan.txt").read_text().splitlines() if line.strip()]
    names = args.e2e_cases.split(",") if args.e2e_cases else listed
    for name in names:
        if name not in listed:
            raise GateError(f"scenario {args.scenario} has no case {name}")
        run([sys.executable, GATE / "gate_case.py", folder / name], work / f"{name}_gate_case.log", 300)
    return [folder / name for name in names]


def e2e_run(command, cases, work, timeout):
    """Runs the bench on every case; a case passes on its TEST PASSED line."""
    figures = []
    failed = []
    for case in cases:
        log = work / f"{case.name}.log"
        try:
            seconds = run([*command, f"+case={case}"], log, timeout)
            passed(log)
            figures.append(f"{case.name} ran in {seconds:.0f} s")
            print(f"PASS  {case.name}: ran in {seconds:.0f} s", flush=True)
        except GateError as error:
            print(f"FAIL  {case.name}: {error}", flush=True)
            failed.append(case.name)
    if failed:
        raise GateError(f"{len(failed)} of {len(cases)} cases failed: {' '.join(failed)}")
    return ", ".join(figures)


def e2e(args, netlist, models, work):
    """One top_e2e packet on the whole netlist in Icarus, with the flops
    starting from a power-up state and the SRAM contents unknown. The smoke
    packet on the small build's netlist took 28 minutes to build and 25 to
    run, about 5 cycles a second, hence the timeouts."""
    chains, streams = PARAMETERS[args.top]
    work.mkdir(parents=True, exist_ok=True)
    cases = e2e_cases(args, work)
    cells = Path(os.environ["PDK_ROOT"]) / PLATFORM / "libs.ref" / "sg13g2_stdcell" / "verilog"
    image = work / "e2e.vvp"
    build = ["iverilog", "-g2012", "-gno-specify", "-DFUNCTIONAL", "-DDVR_GATE", "-s", "tb_gate_e2e",
             f"-Ptb_gate_e2e.NUM_CHAINS={chains}", f"-Ptb_gate_e2e.NUM_STREAMS={streams}", "-o", image,
             power_up_cells(netlist, work), cells / "sg13g2_udp.v", *models, netlist, GATE / "tb_gate_e2e.sv"]
    build_seconds = run(["/usr/bin/time", "-f", "peak memory %M kB", *build], work / "build.log", 6 * 3600)
    runs = e2e_run(["/usr/bin/time", "-f", "peak memory %M kB", "vvp", "-n", image], cases, work, 24 * 3600)
    return f"built in {build_seconds:.0f} s, {runs}"


def e2e_rtl(args, work):
    """The same bench on the RTL in Verilator, and Icarus's parse of the bench
    against a port-only dvr_rx, which needs no netlist."""
    chains, streams = PARAMETERS[args.top]
    work.mkdir(parents=True, exist_ok=True)
    cases = e2e_cases(args, work)
    obj = work / "obj"
    build = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-assign", "unique", "--x-initial", "unique", "-O2", "-j", str(args.jobs),
        "--output-split-cfuncs", "500", "--Mdir", obj, "--top-module", "tb_gate_e2e", "-o", "sim",
        f"-GNUM_CHAINS={chains}", f"-GNUM_STREAMS={streams}", "-F", "rtl/dvr_files.f",
        GATE / "tb_gate_e2e.sv",
    ]
    build_seconds = run(build, work / "build.log", 3600)
    runs = e2e_run([obj / "sim", "+verilator+rand+reset+2", "+verilator+seed+1"], cases, work, 3600)

    # Ports of dvr_rx as the Interface page gives them, flattened as in the netlist
    ports = [("input", 1, "clk"), ("input", 1, "rst_n"), ("input", chains, "adc_valid"),
             ("input", 12 * chains, "adc_i"), ("input", 12 * chains, "adc_q"), ("output", 7, "rf_gain"),
             ("input", 1, "psel"), ("input", 1, "penable"), ("input", 1, "pwrite"), ("input", 12, "paddr"),
             ("input", 32, "pwdata"), ("input", 4, "pstrb"), ("input", 3, "pprot"),
             ("output", 32, "prdata"), ("output", 1, "pready"), ("output", 1, "pslverr"),
             ("output", 1, "m_axis_tvalid"), ("input", 1, "m_axis_tready"), ("output", 32, "m_axis_tdata"),
             ("output", 4, "m_axis_tkeep"), ("output", 1, "m_axis_tuser"), ("output", 1, "m_axis_tlast"),
             ("output", 1, "irq")]
    declarations = [f"    {direction} wire {f'[{width - 1}:0] ' if width > 1 else ''}{name}"
                    for direction, width, name in ports]
    ports_only = work / "dvr_rx_ports.v"
    ports_only.write_text("// dvr_rx ports only, written by run_gate.py\nmodule dvr_rx (\n"
                          + ",\n".join(declarations) + "\n);\nendmodule\n")
    run(["iverilog", "-g2012", "-DDVR_GATE", "-s", "tb_gate_e2e", f"-Ptb_gate_e2e.NUM_CHAINS={chains}",
         f"-Ptb_gate_e2e.NUM_STREAMS={streams}", "-o", work / "parse.vvp", ports_only,
         GATE / "tb_gate_e2e.sv"], work / "parse.log", 600)
    return f"built in {build_seconds:.0f} s, {runs}, and Icarus compiled the bench"


def e2e_four_state(args, work):
    """The same bench on the RTL in Icarus with four-state values, where every
    register and memory word starts unknown, so a value without reset that
    reaches a control decision shows on the outputs. Icarus cannot read the
    RTL's interface ports, unpacked array parameters and named assignment
    patterns, so Yosys elaborates the RTL first with the slang front end of
    make synth, SRAM macros included, and writes it as word-level Verilog.
    Every if and case there is a multiplexer, whose unknown select gives an
    unknown result wherever the two inputs differ."""
    chains, streams = PARAMETERS[args.top]
    work.mkdir(parents=True, exist_ok=True)
    cases = e2e_cases(args, work)
    macros = sorted(sram_folder().glob("RM_IHPSG13_*.v"))
    wrappers = [path for path in macros if "_core_" not in path.name]
    if not wrappers:
        raise GateError(f"no SRAM models in {sram_folder()}")
    blackboxes = [word for path in wrappers for word in ("--blackboxed-module", path.stem)]
    model = work / "dvr_rx_words.v"
    read = ["read_slang", "-D", "SYNTHESIS", "-D", "DVR_SRAM_MACROS", "--keep-hierarchy", "--compat=vcs",
            "--ignore-assertions", "--allow-toplevel-iface-ports", "--top", "dvr_rx",
            "-G", f"NUM_CHAINS={chains}", "-G", f"NUM_STREAMS={streams}", *blackboxes,
            "-F", "rtl/dvr_files.f", *(str(path) for path in macros)]
    script = "; ".join([" ".join(read), "setattr -unset init", "hierarchy -top dvr_rx", "proc", "opt_clean",
                        "memory -nomap", "opt_clean", "simplemap t:$bwmux", "opt_clean",
                        f"write_verilog -noattr {model}"])
    elaborate_seconds = run(["yosys", "-q", "-l", work / "yosys.log", "-p", script], work / "elaborate.log", 3600)

    # The blackboxes are left out of the model, so the PDK's own models take their place
    image = work / "four_state.vvp"
    build = ["iverilog", "-g2012", "-DFUNCTIONAL", "-DDVR_GATE", "-s", "tb_gate_e2e",
             f"-Ptb_gate_e2e.NUM_CHAINS={chains}", f"-Ptb_gate_e2e.NUM_STREAMS={streams}", "-o", image, model,
             *macros, GATE / "tb_gate_e2e.sv"]
    build_seconds = run(build, work / "build.log", 3600)
    runs = e2e_run(["vvp", "-n", image], cases, work, 3600)
    return f"elaborated in {elaborate_seconds:.0f} s, built in {build_seconds:.0f} s, {runs}"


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


MODULE = re.compile(r"^module (\S+)\(", re.M)
INSTANCE = re.compile(r"^  (\S+) (\\\S+ |\S+) \($", re.M)


def netlist_modules(netlist):
    """Module name -> text of every module of a netlist."""
    text = netlist.read_text()
    starts = [(match.group(1), match.start()) for match in MODULE.finditer(text)]
    modules = {}
    for index, (name, start) in enumerate(starts):
        end = text.index("endmodule", start) + len("endmodule")
        modules[name] = text[start:end] + "\n"
    return modules


def unit_netlist(modules, unit, work):
    """The netlist of the first variant of a unit that the top places, with
    everything below it, and a wrapper with the unit's own RTL ports."""
    top = modules["dvr_rx"]
    kinds = [kind for kind, _ in INSTANCE.findall(top) if re.fullmatch(rf"{unit}__\d+", kind)]
    if not kinds:
        raise GateError(f"the netlist places no {unit}")
    root = kinds[0]
    order = []
    pending = [root]
    while pending:
        name = pending.pop()
        if name in order:
            continue
        order.append(name)
        pending += [kind for kind, _ in INSTANCE.findall(modules[name]) if kind in modules]
    part = work / f"{root}.v"
    part.write_text("".join(modules[name] for name in order))

    # RTL header up to the end of the port list, then the netlist inside
    rtl = (ROOT / "rtl" / f"{unit}.sv").read_text()
    header = re.search(rf"^module {unit}\b.*?^\);\n", rtl, re.M | re.S)
    ports = re.search(r"\((.*?)\);", modules[root], re.S).group(1).replace("\n", " ").split(",")
    connections = []
    for port in (port.strip() for port in ports):
        signal = port.lstrip("\\")
        connections.append(f"      .{port}{' ' if port.startswith(chr(92)) else ''}({signal})")
    wrapper = work / f"{unit}_gate.sv"
    wrapper.write_text(f"// {unit} on its netlist {root}, written by run_gate.py\n" + header.group(0)
                       + f"\n  {root} u_netlist (\n" + ",\n".join(connections) + "\n  );\n\nendmodule\n")
    return [wrapper, part]


def unit_bench(args, netlist, models, work, unit_tb):
    """Cases of a unit bench on the unit's netlist. Cases that set parameters
    are left out, because the netlist keeps those of its build."""
    sys.path.insert(0, str(ROOT / "dv"))
    import run_tests

    tb = ROOT / "dv" / "tb" / unit_tb
    unit = "dvr_" + unit_tb
    work.mkdir(exist_ok=True)
    files = unit_netlist(netlist_modules(netlist), unit, work)
    cells = cell_models(work)

    # The bench's packages, interfaces and its own files, without RTL or checkers
    listed = [line.strip() for line in (tb / "files.f").read_text().splitlines() if line.strip()]
    kept = [name for name in listed if not name.startswith(("rtl/", "dv/chk/")) or name.endswith(("_pkg.sv", "_if.sv"))]
    obj = work / "obj"
    build = [
        "verilator", "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
        "--x-assign", "unique", "--x-initial", "unique", "-j", str(args.jobs), "-DFUNCTIONAL",
        "--output-split", "20000", "--output-split-cfuncs", "500", "-MAKEFLAGS", "OPT_FAST=-O1",
        "--Mdir", obj, "--top-module", f"tb_{unit_tb}", "-o", "sim",
        *kept, cells, *files, *models,
    ]
    build_seconds = run(["/usr/bin/time", "-f", "peak memory %M kB", *build], work / "build.log", 3600)
    cases = [case for case in run_tests.cases_of(tb) if not case[1]]
    if args.cases:
        cases = [case for case in cases if case[0].split(".", 1)[1] in args.cases.split(",")]
    if not cases:
        raise GateError(f"no case of {unit_tb} runs without parameters")
    failed = []
    for name, _, settings in cases:
        case = work / name
        case.mkdir(exist_ok=True)
        gen = tb / "gen.py"
        try:
            if gen.exists():
                run([sys.executable, gen, case, *(setting[1:] for setting in settings)], case / "gen.log", 900)
            log = case / "log.txt"
            run([obj / "sim", f"+outdir={case}", "+verilator+rand+reset+2", "+verilator+seed+1", *settings], log,
                3600)
            passed(log)
            print(f"PASS  {name}", flush=True)
        except GateError as error:
            print(f"FAIL  {name}: {error}", flush=True)
            failed.append(name)
    if failed:
        raise GateError(f"{len(failed)} of {len(cases)} cases failed: {' '.join(failed)}")
    return f"built in {build_seconds:.0f} s, {len(cases)} cases passed"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", type=Path, help="work folder of make synth")
    parser.add_argument("--build", type=Path, required=True)
    parser.add_argument("--top", default="dvr_rx_small", choices=sorted(PARAMETERS))
    parser.add_argument("--scenario", default="smoke")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--cases", help="cases of a unit bench separated by commas, all by default")
    parser.add_argument("--e2e-cases", help="case folders of the scenario for e2e, e2e_rtl and e2e_four_state "
                        "separated by commas, all by default")
    parser.add_argument("steps", nargs="*",
                        default=["e2e_rtl", "e2e_four_state", "reset", "e2e", "unit:viterbi", "unit:fft"],
                        help="e2e, e2e_rtl, e2e_four_state, reset, or unit:NAME for the bench dv/tb/NAME")
    args = parser.parse_args()

    work = (args.build / args.top).resolve()
    work.mkdir(parents=True, exist_ok=True)
    netlist = models = None
    if any(step not in ("e2e_rtl", "e2e_four_state") for step in args.steps):
        if args.work is None:
            print("gate: no --work folder of make synth given")
            return 1
        netlist = args.work / "results" / PLATFORM / args.top / "base" / "1_2_yosys.v"
        if not netlist.is_file():
            print(f"gate: no netlist {netlist}, run make synth SYN_TOPS={args.top} first")
            return 1
        try:
            models = sram_models(netlist)
            ports = re.search(r"^\s*input\s+\[(\d+):0\]\s+adc_valid;", netlist.read_text(), re.M)
            if not ports or int(ports.group(1)) + 1 != PARAMETERS[args.top][0]:
                raise GateError(f"adc_valid of {netlist} does not match {args.top}")
        except GateError as error:
            print(f"gate: {error}")
            return 1

    failures = 0
    for step in args.steps:
        try:
            if step == "e2e":
                figures = e2e(args, netlist, models, work / "e2e")
                name = f"top_e2e.{args.scenario} on the netlist"
            elif step == "e2e_rtl":
                figures = e2e_rtl(args, work / "e2e_rtl")
                name = f"top_e2e.{args.scenario} on the RTL"
            elif step == "e2e_four_state":
                figures = e2e_four_state(args, work / "e2e_four_state")
                name = f"top_e2e.{args.scenario} on the RTL with four-state values"
            elif step.startswith("unit:"):
                name = step
                figures = unit_bench(args, netlist, models, work / step.replace(":", "_"), step[5:])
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
