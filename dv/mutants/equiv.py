#!/usr/bin/env python3
"""Prove surviving mutants equivalent to the original RTL with SymbiYosys."""

import argparse
import concurrent.futures
import itertools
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
# unless it lists parameter sets, which are both builds' parameters for a line
# that depends on them, or the sets a line idle at the defaults is used with. A masked
# register may differ between the copies wherever its mask register is 0 (bit
# for bit, or one mask bit for a whole entry). An invariant names registers in
# braces and must hold from the first reset on. Arrays become plain registers
# unless the row keeps them as memories, which names each entry a mask picks.
# A pruned row compares only the register bits that can reach an output, and a
# row may give itself more time per parameter set than the default.
SMALL = {"NUM_CHAINS": 2, "NUM_STREAMS": 2}
LARGE = {"NUM_CHAINS": 4, "NUM_STREAMS": 4}
PLANS = {
    "M005": {"params": [SMALL, LARGE]},
    "M015": {"params": [{}, {"DELAY": 2}, {"DELAY": 1}]},
    "M023": {"masked": [("buffer_drop", "buffer_full")]},
    "M034": {"params": [SMALL, LARGE]},
    "M037": {"params": [SMALL, LARGE],
             "masked": [(f"entry_fields[{e}]", f"header_seen[{e}]") for e in range(4)],
             "invariants": ["({header_good} & ~{header_seen}) == '0"], "memories": True},
    "M056": {"prune": True, "timeout": 1200},
    "M067": {"params": [{}, {"IN_W": 18}, {"IN_W": 18, "IN_FRAC": 8}]},
    "M057": {"top": "dvr_mimo_det_store_env", "env": ["dv/mutants/dvr_mimo_det_store_env.sv"],
             "timeout": 900},
}


def detector_plan():
    """Masks and invariants of the detector's decisions (M057).

    A decision is compared only while the row in the cancellation stage is
    valid and of a later step. That holds because every valid row of step
    j > 0 has the row of step j - 1 one stage ahead of it, from the issue to
    the cancellation, and a valid row carries no cancellation term of its own
    step or a later one.
    """
    cmult = "u_det.g_chain[0].u_cmult.valid_pipe"
    rotate = "u_det.u_rotate"
    stages = [("{u_det.issue_busy}", "{u_det.issue_step}", None),
              ("{read_pipe}[0]", "{u_det.read_ctx[185:184]}", None),
              ("{read_pipe}[1]", "{u_det.read_ctx[25:24]}", None)]
    for entry in range(4):
        base = 160 * (3 - entry)
        stages.append((f"{{{cmult}}}[{entry}]", f"{{u_det.row_pipe[{base + 15}:{base + 14}]}}",
                       ("u_det.row_pipe", base)))
    stages.append(("{u_det.sum_valid}", "{u_det.sum_row[15:14]}", ("u_det.sum_row", 0)))
    stages.append(("{u_det.z_valid}", "{u_det.z_row[15:14]}", ("u_det.z_row", 0)))
    for entry in range(4):
        pipe = f"{rotate}.user_pipe[{160 * (4 - entry) - 1}:{160 * (3 - entry)}]"
        stages.append((f"{{{rotate}.valid_pipe}}[{entry}]", f"{{{pipe}}}[15:14]", (pipe, None)))

    invariants = []
    for (valid_ahead, step_ahead, _), (valid, step, _) in zip(stages[1:], stages):
        invariants.append(f"!({valid} && {step} != 2'd0) || "
                          f"({valid_ahead} && {step_ahead} == {step} - 2'd1)")
    for valid, step, (payload, base) in (stage for stage in stages if stage[2]):
        for k in range(3):
            low = 34 + 42 * k
            if base is None:
                terms = [f"{{{payload}}}[{low + 41}:{low}] == '0"]
            else:
                terms = [f"{{{payload}[{base + low + 20}:{base + low}]}} == '0",
                         f"{{{payload}[{base + low + 41}:{base + low + 21}]}} == '0"]
            invariants.append(f"!{valid} || {step} > 2'd{k} || ({' && '.join(terms)})")

    valid, step, _ = stages[-1]
    masked = [(f"u_det.decision_re[{11 - 4 * k}:{8 - 4 * k}]", f"{valid} && {step} > 2'd{k}")
              for k in range(3)]
    # The FIFO input register shows up under three names
    masked += [(register, "u_det.out_push")
               for register in ("u_det.out_entry[62:47]", "u_det.out_entry[46:31]",
                                "u_det.u_out.in_data", "u_det.u_out.g_ram.u_ram.wr_data")]
    # With each decision mask fixed to a constant, the solver can merge the
    # copies' products wherever the decisions agree
    return {"masked": masked, "invariants": invariants, "aliases": True, "split": True}


PLANS["M057"].update(detector_plan())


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
read_slang --allow-toplevel-iface-ports -Wno-range-oob{memories} -F {rtl}/dvr_files.f{env} --top {top}{params}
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


def mask_terms(ports, signal, mask, width, state):
    """Current and next value of a mask over a register of the given width.

    A mask is a register, one bit of one, a condition on registers in braces
    (one bit for the whole register), or a constant (the bits of a pruned row).
    """
    if isinstance(mask, int):
        constant = f"{width}'b{mask:0{width}b}"
        return constant, constant
    if "{" in mask:
        now, then = f"({state(mask, '', 'q')})", f"({state(mask, 'gold_', 'd')})"
    elif f"{mask}.q" in ports:
        now, then = signal[f"{mask}.q"], f"gold_{signal[mask + '.d']}"
        if ports[f"{mask}.q"][1] == width:
            return now, then
        if ports[f"{mask}.q"][1] != 1:
            raise KeyError(f"mask {mask} is {ports[mask + '.q'][1]} bits for {width}")
    else:
        match = re.fullmatch(r"(.+)\[(\d+)\]", mask)
        if not match or f"{match.group(1)}.q" not in ports:
            raise KeyError(f"no register {mask} for a mask")
        register, bit = match.group(1), match.group(2)
        now, then = f"{signal[register + '.q']}[{bit}]", f"gold_{signal[register + '.d']}[{bit}]"
    return f"{{{width}{{{now}}}}}", f"{{{width}{{{then}}}}}"


def alias_invariants(ports, path, name):
    """Register ports that expose the same flip-flop bit hold the same value."""
    module = json.loads(path.read_text())["modules"][name]
    first = {}
    invariants = []
    for port in sorted(ports):
        if not port.endswith(".d"):
            continue
        for index, bit in enumerate(module["ports"][port]["bits"]):
            if not isinstance(bit, int):
                continue
            register = port[:-2]
            if bit in first:
                other, other_index = first[bit]
                invariants.append(f"{{{register}}}[{index}] == {{{other}}}[{other_index}]")
            else:
                first[bit] = (register, index)
    return invariants


def miter_source(ports, masked, invariants, case=None):
    """The two copies on shared inputs, with the masked registers' gate sides free.

    A case fixes the current value of some condition masks, which then enter
    the step as constants.
    """
    case = case or {}
    signal = {port: f"p{number}" for number, port in enumerate(sorted(ports))}
    lines = ["module dvr_equiv_miter ("]
    inputs = [port for port in sorted(ports) if ports[port][0] == "input"]
    outputs = [port for port in sorted(ports) if ports[port][0] == "output"]
    # A mask fixed to 1 ties the gate side to the gold one outright
    tied = {register for register, mask in masked if case.get(mask) == 1}
    free = {f"{register}.q": f"g{number}" for number, (register, _) in enumerate(masked)
            if register not in tied}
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
    for condition, value in case.items():
        checks.append(f"    assume (({state(condition, '', 'q')}) == 1'b{value});")
    if "rst_n" in ports:
        checks.append(f"    if (reset_step) assume ({signal['rst_n']} == 1'b0);")
    for register in free:
        checks.append(f"    if (reset_step) assume ({signal[register]} == {free[register]});")
    for invariant in invariants:
        checks.append(f"    if (!reset_step) assume ({state(invariant, '', 'q')});")
        checks.append(f"    assert ({state(invariant, 'gold_', 'd')});")
    masked_next = set()
    for register, mask in masked:
        pick_now, pick_then = mask_terms(ports, signal, mask, ports[f"{register}.q"][1], state)
        q = signal[f"{register}.q"]
        d = signal[f"{register}.d"]
        if register not in tied:
            if mask in case:
                pick_now = "'0"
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


def impossible(folder):
    """A case whose assumptions no state meets holds trivially."""
    log = folder / "engine_0" / "logfile_basecase.txt"
    return log.exists() and "Assumptions are unsatisfiable" in log.read_text()


def induct(top, params, plan, target, timeout):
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
    masked = plan.get("masked", [])
    invariants = plan.get("invariants", [])
    prune = plan.get("prune", False)
    env = "".join(f" {ROOT / path}" for path in plan.get("env", []))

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
        def side(name, rtl):
            script = work / f"{name}.ys"
            script.write_text(SIDE.format(rtl=rtl, top=top, params=options, name=name, env=env,
                                          memories="" if plan.get("memories") else
                                          " --no-implicit-memories",
                                          prune=PRUNE.format(name=name) if prune else ""))
            return run(["yosys", "-q", "-l", f"{name}.log", str(script)], out)

        # The two copies are read at the same time
        with concurrent.futures.ThreadPoolExecutor(2) as pool:
            codes = dict(zip(("gold", "gate"), pool.map(side, ("gold", "gate"),
                                                        (target / "gold" / "rtl", target / "rtl"))))
        for side_name, code in codes.items():
            if code is None:
                return "not proved", f"{name}: no result within {timeout} s, see {log}"
            if code != 0:
                return "not proved", f"{name}: yosys failed on {side_name}, see {work / (side_name + '.log')}"

        gold = ports_of(work / "gold.json", "gold")
        gate = ports_of(work / "gate.json", "gate")
        if gold != gate:
            differ = sorted(set(gold.items()) ^ set(gate.items()))[:4]
            return "not proved", f"{name}: the copies have different registers or ports {differ}"
        if prune:
            # A bit live on either side is compared
            live = live_bits(work / "gold_live.json") | live_bits(work / "gate_live.json")
            masked = masked + dead_masks(gold, live)
        if plan.get("aliases"):
            invariants = invariants + alias_invariants(gold, work / "gold.json", "gold")
        # One proof per combination of the condition masks' current values
        cases = [None]
        if plan.get("split"):
            conditions = sorted({mask for _, mask in masked if isinstance(mask, str) and "{" in mask})
            cases = [dict(zip(conditions, values))
                     for values in itertools.product((0, 1), repeat=len(conditions))]
        try:
            sources = [miter_source(gold, masked, invariants, case) for case in cases]
        except KeyError as problem:
            return "not proved", f"{name}: {problem}"

        # The cases are independent proofs and run at the same time
        def prove_case(number):
            miter = "miter" if cases[number] is None else f"miter_{number}"
            (work / f"{miter}.sv").write_text(sources[number])
            (work / f"{miter}.sby").write_text(SBY.replace("miter.sv", f"{miter}.sv"))
            code = run(["sby", "-f", f"{miter}.sby"], out)
            if code is None:
                return "not proved", f"{name}: no result within {timeout} s, see {log}"
            status = work / miter / "status"
            verdict = status.read_text().split()[0] if status.exists() else ""
            if verdict == "FAIL":
                return "differs", f"{name}: see {work / miter / 'logfile.txt'}"
            if cases[number] and impossible(work / miter):
                return "impossible", ""
            if code != 0 or verdict != "PASS":
                return "not proved", f"{name}: sby returned {code}, see {log}"
            return "proved", ""

        with concurrent.futures.ThreadPoolExecutor(len(cases)) as pool:
            verdicts = list(pool.map(prove_case, range(len(cases))))
        for verdict in ("differs", "not proved"):
            for result, detail in verdicts:
                if result == verdict:
                    return result, detail
        proved_cases = sum(result == "proved" for result, _ in verdicts)
    if not proved_cases:
        return "not proved", f"{name}: no case is possible, see {log}"
    return "proved", name


def prepare(identifier, rows, work, timeout):
    """The row's copy and its proofs, one per parameter set, or a result if it cannot run."""
    row = rows.get(identifier)
    if row is None:
        return "no such row", []
    index, note = locate(row)
    if index is None:
        return note, []
    target = work / identifier
    build_copy(row, index, target)
    plan = PLANS.get(identifier, {})
    top = plan.get("top", module_of(ROOT / row["file"]))
    return "", [(top, params, plan, target, max(timeout, plan.get("timeout", 0)))
                for params in plan.get("params", [{}])]


def verdict(outcomes):
    """Every parameter set has to hold."""
    order = ["differs", "not proved", "proved"]
    result = min((r for r, _ in outcomes), key=order.index)
    return result, "; ".join(d for r, d in outcomes if r == result)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("ids", nargs="+")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--work", default=str(ROOT / "build" / "equiv"))
    parser.add_argument("--timeout", type=int, default=180,
                        help="seconds for one parameter set of a row")
    parser.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2),
                        help="rows proved at a time")
    args = parser.parse_args()

    rows = {row["id"]: row for row in read_table(Path(args.table))}
    work = Path(args.work).resolve()
    identifiers = [i for word in args.ids for i in word.split(",") if i]

    # Every parameter set of every row is one job, and the rows given the most
    # time start first
    start = time.time()
    results = []
    proofs = {}
    for identifier in identifiers:
        problem, proofs[identifier] = prepare(identifier, rows, work, args.timeout)
        if problem:
            results.append("not proved")
            print(f"{identifier} not proved (0 s) {problem}", flush=True)
            del proofs[identifier]
    jobs = sorted(((identifier, proof) for identifier in proofs for proof in proofs[identifier]),
                  key=lambda job: -PLANS.get(job[0], {}).get("timeout", 0))
    outcomes = {identifier: [] for identifier in proofs}
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        futures = {pool.submit(induct, *proof): identifier for identifier, proof in jobs}
        for future in concurrent.futures.as_completed(futures):
            identifier = futures[future]
            outcomes[identifier].append(future.result())
            if len(outcomes[identifier]) == len(proofs[identifier]):
                result, detail = verdict(outcomes[identifier])
                results.append(result)
                print(f"{identifier} {result} ({time.time() - start:.0f} s) {detail}", flush=True)
    passed = results.count("proved")
    failed = len(results) - passed
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
