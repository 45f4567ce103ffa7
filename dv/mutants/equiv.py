#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the original RTL with SymbiYosys."""

import argparse
import json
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

# Proof plan per row. A row runs on its module with the default parameters
# unless it lists parameter sets, which are the smallest instances that hold
# the line, or the sets a line idle at the defaults is used with. A masked
# register may differ between the copies wherever its mask register is 0 (bit
# for bit, or one mask bit for a whole entry). An invariant names registers in
# braces and must hold from the first reset on. Arrays become plain registers
# unless the row keeps them as memories, which names each entry a mask picks.
# A pruned row compares only the register bits that can reach an output, and a
# row may give itself more time per parameter set than the default.
SMALL = {"NUM_CHAINS": 2, "NUM_STREAMS": 2}
PLANS = {
    "M005": {"params": [SMALL]},
    "M015": {"params": [{}, {"DELAY": 2}, {"DELAY": 1}]},
    "M023": {"masked": [("buffer_drop", "buffer_full")]},
    "M034": {"params": [SMALL]},
    "M037": {"params": [SMALL],
             "masked": [(f"entry_fields[{e}]", f"header_seen[{e}]") for e in range(4)],
             "invariants": ["({header_good} & ~{header_seen}) == '0"], "memories": True},
    "M056": {"prune": True, "timeout": 1200},
}


def module_of(path):
    match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
    return match.group(1)


def build_copy(row, index, target):
    if target.exists():
        shutil.rmtree(target)
    target.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", target / "rtl")
    shutil.copytree(ROOT / "rtl", target / "gold" / "rtl")

    path = target / row["file"]
    text = path.read_text()
    lines = text.splitlines()
    lines[index] = row["new"]
    path.write_text("\n".join(lines) + ("\n" if text.endswith("\n") else ""))


# Each copy is flattened and every flip-flop is split into an input
# (its output) and an output (its next value), so that one combinational step
# covers every state. The step starts either from the reset cycle, with both
# copies in the same state, or from any state in which the copies agree up to
# the masks and the invariants hold. It asserts that the outputs agree and that
# the next states agree and hold the invariants again. Undefined values are 0
# in both copies, so that an out-of-range read cannot tell them apart.
SIDE = """\
read_slang --allow-toplevel-iface-ports -Wno-range-oob{memories} -F {rtl}/dvr_files.f --top {top}{params}
hierarchy -top {top}
proc
flatten
memory -nomap -nordff
memory_map
opt_clean
async2sync
dffunmap
splitnets -driver
opt_clean
{prune}expose -evert-dff {top}/t:$dff
setundef -zero -undriven
opt_clean
rename {top} {name}
hierarchy -top {name}
select -assert-none {name}/t:$*ff* {name}/t:$*latch* {name}/t:$mem*
write_rtlil {name}.il
write_json {name}.json
"""

# The same netlist cut into single bits wherever a cell allows it, so that
# opt_clean drops every flip-flop bit that reaches no output. Only the
# remaining flip-flops are written, to tell which register bits are live.
PRUNE = """\
design -save whole
bmuxmap
demuxmap
pmuxtree
simplemap
opt_clean
delete t:* t:$_DFF_P_ %d
write_json {name}_live.json
design -load whole
"""

SBY = """\
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_rtlil gold.il
read_rtlil gate.il
read -formal miter.sv
prep -flatten -top dvr_equiv_miter

[files]
gold.il
gate.il
miter.sv
"""


def escaped(name):
    return "\\" + name + " "


def ports_of(path, name):
    module = json.loads(path.read_text())["modules"][name]
    return {port: (value["direction"], len(value["bits"])) for port, value in module["ports"].items()}


def live_bits(path):
    """Register bits of a pruned netlist, as (wire, bit) pairs under every name of the bit."""
    module = json.loads(path.read_text())["modules"]
    cells = next(iter(module.values()))
    outputs = {bit for cell in cells["cells"].values() if cell["type"].startswith("$_DFF_")
               for bit in cell["connections"]["Q"]}
    return {(wire, index) for wire, net in cells["netnames"].items()
            for index, bit in enumerate(net["bits"]) if bit in outputs}


def dead_masks(ports, live):
    """Constant masks that free every register bit outside the live set."""
    masked = []
    for port in sorted(ports):
        if not port.endswith(".q"):
            continue
        register = port[:-2]
        width = ports[port][1]
        bits = "".join("1" if (register, i) in live else "0" for i in reversed(range(width)))
        if "0" in bits:
            masked.append((register, int(bits, 2)))
    return masked


def mask_of(ports, mask):
    """Current and next value of a mask, and its width: a register or one bit of one."""
    if isinstance(mask, int):
        return None, None, None, mask
    if f"{mask}.q" in ports:
        return f"{mask}.q", f"{mask}.d", ports[f"{mask}.q"][1], None
    match = re.fullmatch(r"(.+)\[(\d+)\]", mask)
    if match and f"{match.group(1)}.q" in ports:
        return f"{match.group(1)}.q", f"{match.group(1)}.d", 1, int(match.group(2))
    raise KeyError(f"no register {mask} for a mask")


def miter_source(ports, masked, invariants):
    """The two copies on shared inputs, with the masked registers' gate sides free."""
    signal = {port: f"p{number}" for number, port in enumerate(sorted(ports))}
    lines = ["module dvr_equiv_miter ("]
    inputs = [port for port in sorted(ports) if ports[port][0] == "input"]
    outputs = [port for port in sorted(ports) if ports[port][0] == "output"]
    free = {f"{register}.q": f"g{number}" for number, (register, _) in enumerate(masked)}
    declared = ["    input logic reset_step"]
    declared += [f"    input logic [{ports[p][1] - 1}:0] {signal[p]}" for p in inputs]
    declared += [f"    input logic [{ports[p][1] - 1}:0] {free[p]}" for p in free]
    lines.append(",\n".join(declared))
    lines.append(");")
    for port in outputs:
        width = ports[port][1]
        lines.append(f"  logic [{width - 1}:0] gold_{signal[port]};")
        lines.append(f"  logic [{width - 1}:0] gate_{signal[port]};")

    for side in ("gold", "gate"):
        connections = []
        for port in sorted(ports):
            if ports[port][0] == "input":
                wire = free[port] if side == "gate" and port in free else signal[port]
            else:
                wire = f"{side}_{signal[port]}"
            connections.append(f"      .{escaped(port)}({wire})")
        lines.append(f"  {side} u_{side} (")
        lines.append(",\n".join(connections))
        lines.append("  );")

    def state(template, prefix, end):
        return re.sub(r"\{([^}]+)\}", lambda m: prefix + signal[f"{m.group(1)}.{end}"], template)

    checks = []
    if "rst_n" in ports:
        checks.append(f"    if (reset_step) assume ({signal['rst_n']} == 1'b0);")
    for register in free:
        checks.append(f"    if (reset_step) assume ({signal[register]} == {free[register]});")
    for invariant in invariants:
        checks.append(f"    if (!reset_step) assume ({state(invariant, '', 'q')});")
        checks.append(f"    assert ({state(invariant, 'gold_', 'd')});")
    masked_next = set()
    for register, mask in masked:
        now, then, width, bit = mask_of(ports, mask)
        reg_width = ports[f"{register}.q"][1]
        if now is None:
            pick_now = pick_then = f"{reg_width}'b{bit:0{reg_width}b}"
        else:
            pick_now = signal[now] + (f"[{bit}]" if bit is not None else "")
            pick_then = f"gold_{signal[then]}" + (f"[{bit}]" if bit is not None else "")
        if width == 1:
            pick_now, pick_then = f"{{{reg_width}{{{pick_now}}}}}", f"{{{reg_width}{{{pick_then}}}}}"
        elif width is not None and width != reg_width:
            raise KeyError(f"mask {mask} is {width} bits for {reg_width}")
        q = signal[f"{register}.q"]
        d = signal[f"{register}.d"]
        checks.append(f"    assume ((({q} ^ {free[register + '.q']}) & {pick_now}) == '0);")
        checks.append(f"    assert (((gold_{d} ^ gate_{d}) & {pick_then}) == '0);")
        masked_next.add(f"{register}.d")
    for port in outputs:
        if port not in masked_next:
            checks.append(f"    assert (gold_{signal[port]} == gate_{signal[port]});")
    lines.append("  always_comb begin")
    lines.extend(checks)
    lines.append("  end")
    lines.append("endmodule")
    return "\n".join(lines) + "\n"


def induct(top, params, masked, invariants, memories, prune, target, timeout):
    """Run the induction step with SymbiYosys and return (result, detail)."""
    suffix = "".join(f"_{name}{value}" for name, value in params.items())
    name = f"{top}{suffix}"
    work = target / name
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    options = "".join(f" -G {key}={value}" for key, value in params.items())
    log = target / f"{name}.log"
    deadline = time.time() + timeout

    def run(command, out):
        process = subprocess.Popen(command, cwd=work, stdout=out, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            process.wait(timeout=max(1, deadline - time.time()))
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None
        return process.returncode

    with open(log, "w") as out:
        for side, rtl in (("gold", target / "gold" / "rtl"), ("gate", target / "rtl")):
            script = work / f"{side}.ys"
            script.write_text(SIDE.format(rtl=rtl, top=top, params=options, name=side,
                                          memories="" if memories else " --no-implicit-memories",
                                          prune=PRUNE.format(name=side) if prune else ""))
            code = run(["yosys", "-q", "-l", f"{side}.log", str(script)], out)
            if code is None:
                return "not proved", f"{name}: no result within {timeout} s, see {log}"
            if code != 0:
                return "not proved", f"{name}: yosys failed on {side}, see {work / (side + '.log')}"

        gold = ports_of(work / "gold.json", "gold")
        gate = ports_of(work / "gate.json", "gate")
        if gold != gate:
            differ = sorted(set(gold.items()) ^ set(gate.items()))[:4]
            return "not proved", f"{name}: the copies have different registers or ports {differ}"
        if prune:
            # A bit live on either side is compared
            live = live_bits(work / "gold_live.json") | live_bits(work / "gate_live.json")
            masked = masked + dead_masks(gold, live)
        try:
            (work / "miter.sv").write_text(miter_source(gold, masked, invariants))
        except KeyError as problem:
            return "not proved", f"{name}: {problem}"
        (work / "miter.sby").write_text(SBY)
        code = run(["sby", "-f", "miter.sby"], out)

    if code is None:
        return "not proved", f"{name}: no result within {timeout} s, see {log}"
    status = work / "miter" / "status"
    verdict = status.read_text().split()[0] if status.exists() else ""
    if code == 0 and verdict == "PASS":
        return "proved", name
    if verdict == "FAIL":
        return "differs", f"{name}: see {work / 'miter' / 'logfile.txt'}"
    return "not proved", f"{name}: sby returned {code}, see {log}"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--work", default=str(ROOT / "build" / "equiv"))
    parser.add_argument("--timeout", type=int, default=180,
                        help="seconds for one parameter set of a row")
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
                plan = PLANS.get(identifier, {})
                outcomes = [induct(top, params, plan.get("masked", []),
                                   plan.get("invariants", []), plan.get("memories", False),
                                   plan.get("prune", False), target,
                                   max(args.timeout, plan.get("timeout", 0)))
                            for params in plan.get("params", [{}])]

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
