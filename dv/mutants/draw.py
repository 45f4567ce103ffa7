#!/usr/bin/env python3
"""Draw RTL lines for the mutant table and pick one fault on each."""

import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
RTL = ROOT / "rtl"
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "waiver"]

# Unit and the bench case that must catch its mutants. Several cases are
# separated by spaces and a mutant is killed when any of them fails.
UNIT_TESTS = {
    "dvr_agc_det": "agc_det.mp10 agc_det.saturate agc_det.stray_late agc_det.tone agc_det.noise",
    "dvr_chest": "chest.stall_large chest.smooth_large chest.mask_large",
    "dvr_cmult": "common_cmult.mixed",
    "dvr_coef_store": "mimo.large_stall",
    "dvr_cordic": "common_cordic",
    "dvr_deint": "deint.stream deint.stalls deint.resets",
    "dvr_demap": "demap.stalls demap.reset",
    "dvr_fdbuf": "fdbuf.traffic_large fdbuf.flush_large fdbuf.overrun_large",
    "dvr_fe": ("fe.rate_large fe.dc_large fe.sat_large fe.rot_large fe.decim_large fe.strobe_large "
               "fe.slip_large fe.restart_large"),
    "dvr_fft": "fft.random fft.saturate fft.exponent fft.backpressure",
    "dvr_fft_win": ("fft_win.streams_large fft_win.header_large fft_win.slip_large fft_win.level_large "
                    "fft_win.overrun_large fft_win.flush_large fft_win.backpressure_large"),
    "dvr_fifo": "common_fifo.flops_d5 common_fifo.ram_d3",
    "dvr_hdr": "hdr.large hdr.reset",
    "dvr_mimo_det": "mimo.large_stall",
    "dvr_outbuf": "outbuf.random outbuf.order outbuf.stall outbuf.reset",
    "dvr_pkt_ctrl": "pkt_ctrl.large",
    "dvr_mimo_prep": "mimo.large_stall",
    "dvr_payload": "payload.large payload.fast",
    "dvr_ram_1p": "common_ram.w24_d256_outreg common_ram.w5_d6",
    "dvr_ram_2p": "common_ram.w24_d256_outreg common_ram.w5_d6",
    "dvr_recip": "common_recip.q16_8",
    "dvr_regs": "regs.large",
    "dvr_rsqrt": "common_recip.q16_8",
    "dvr_sync": "sync.mp10 sync.mp30 sync.narrow30 sync.noltf",
    "dvr_track": "track.large_4ss_phase track.large_4ss_sco_plus40 track.large_4ss_flush_reads",
    "dvr_viterbi": "viterbi.backpressure viterbi.rate34 viterbi.short_blocks viterbi.resets",
}

CONTROL_WORDS = re.compile(
    r"valid|ready|state|count|enable|_en\b|\ben_|last|first|start|done|busy|full|empty"
    r"|rst_n|reset|flush|stall|pointer|ptr|timer", re.I)
DECLARATION = re.compile(
    r"^\s*(input|output|inout|logic|wire|reg|bit|int|integer|genvar|typedef|parameter|module"
    r"|import|function|task|interface|modport|package|struct|enum)\b")
KEYWORDS = {"return", "begin", "else", "default", "assign", "case", "if", "and", "or", "not"}
USER_DECLARATION = re.compile(r"^\s*[\w:]+(\s+signed)?\s*(\[[^\]]*\]\s*)*\w+(\s*\[[^\]]*\])*\s*;\s*$")


# Line parsing

def code_part(line):
    """The line with its comment cut off and string contents blanked."""
    out = []
    in_string = False
    i = 0
    while i < len(line):
        ch = line[i]
        if in_string:
            out.append(ch if ch == '"' else " ")
            in_string = ch != '"'
        elif ch == '"':
            out.append(ch)
            in_string = True
        elif line.startswith("//", i):
            break
        else:
            out.append(ch)
        i += 1
    return "".join(out)


def depths(code):
    level = 0
    result = []
    for ch in code:
        if ch in ")]}":
            level -= 1
        result.append(level)
        if ch in "([{":
            level += 1
    return result


def assignment_at(code):
    """Index of the nonblocking or blocking assignment, or None."""
    level = depths(code)
    for match in re.finditer(r"<=|(?<![=!<>])=(?!=)", code):
        if level[match.start()] == 0:
            return match.start() if match.group() == "<=" else None
    return None


def is_operand_end(code, index):
    """True when the first non-blank character before index ends an operand."""
    before = code[:index].rstrip()
    word = re.search(r"\w+$", before)
    if word and word.group() in KEYWORDS:
        return False
    return bool(before) and (before[-1].isalnum() or before[-1] in "_)]}'")


def mutable_code(line):
    """Span of the line that operators may touch, or None for a declaration."""
    code = code_part(line)
    if not code.strip() or code.lstrip().startswith(("`", "$", "/*", "*")):
        return None
    if re.match(r"^\s*localparam\b", code):
        equal = code.find("=")
        return None if equal < 0 else " " * (equal + 1) + code[equal + 1:]
    if DECLARATION.match(code) or USER_DECLARATION.match(code):
        return None
    return code


# Operators, in their fixed order. Each returns (start, end, replacement) tuples.

def op_eq_ne(code):
    return [(m.start(), m.end(), "!=" if m.group() == "==" else "==")
            for m in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code)]


def op_relation(code):
    assign = assignment_at(code)
    swap = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    return [(m.start(), m.end(), swap[m.group()])
            for m in re.finditer(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", code)
            if m.start() != assign]


def op_logic_and_or(code):
    return [(m.start(), m.end(), "||" if m.group() == "&&" else "&&")
            for m in re.finditer(r"&&|\|\|", code)]


def op_bit_and_or(code):
    return [(m.start(), m.end(), "|" if m.group() == "&" else "&")
            for m in re.finditer(r"(?<![&|~])[&|](?![&|=])", code)
            if is_operand_end(code, m.start())]


def op_add_sub(code):
    return [(m.start(), m.end(), "-" if m.group() == "+" else "+")
            for m in re.finditer(r"(?<![+\-])[+\-](?![+\-:=>])", code)
            if is_operand_end(code, m.start())]


def op_shift(code):
    swap = {"<<": ">>", ">>": "<<", "<<<": ">>>", ">>>": "<<<"}
    return [(m.start(), m.end(), swap[m.group()]) for m in re.finditer(r"<<<|>>>|<<|>>", code)]


def op_constant_bit(code):
    found = [(m.start(1), m.end(1), "1" if m.group(1) == "0" else "0")
             for m in re.finditer(r"\b1'b([01])\b", code)]
    found += [(m.start(1), m.end(1), "1" if m.group(1) == "0" else "0")
              for m in re.finditer(r"(?<![\w'])'([01])(?!\w)", code)]
    return sorted(found)


def op_constant_step(code):
    # A sized value that would overflow its width is left alone
    found = [(m.start(2), m.end(2), str(int(m.group(2)) + 1))
             for m in re.finditer(r"\b(\d+)'[sS]?[dD](\d+)\b", code)
             if int(m.group(2)) + 1 < 2 ** int(m.group(1))]
    found += [(m.start(), m.end(), str(int(m.group()) + 1))
              for m in re.finditer(r"(?<![\w'.$])\d+(?![\w'.])", code)]
    return sorted(found)


def op_drop_not(code):
    return [(m.start(), m.end(), "")
            for m in re.finditer(r"!(?!=)|~(?![\^&|])", code)]


def op_negate_if(code):
    found = []
    level = depths(code)
    for m in re.finditer(r"\bif\s*\(", code):
        open_at = m.end() - 1
        for close_at in range(open_at + 1, len(code)):
            if code[close_at] == ")" and level[close_at] == level[open_at]:
                inner = code[open_at + 1:close_at]
                found.append((open_at, close_at + 1, f"(!({inner}))"))
                break
    return found


def op_swap_select(code):
    found = []
    for m in re.finditer(r"([A-Za-z_][\w.]*)\[(\d+):(\d+)\]", code):
        name, high, low = m.group(1), int(m.group(2)), int(m.group(3))
        if high == low + 1:
            found.append((m.start(), m.end(), f"{{{name}[{low}], {name}[{high}]}}"))
    return found


OPERATORS = [
    ("eq_ne", op_eq_ne),
    ("relation", op_relation),
    ("logic_and_or", op_logic_and_or),
    ("bit_and_or", op_bit_and_or),
    ("add_sub", op_add_sub),
    ("shift", op_shift),
    ("constant_bit", op_constant_bit),
    ("constant_step", op_constant_step),
    ("drop_not", op_drop_not),
    ("negate_if", op_negate_if),
    ("swap_select", op_swap_select),
]


def candidates(line):
    code = mutable_code(line)
    if code is None:
        return []
    return [(name, found) for name, operator in OPERATORS if (found := operator(code))]


def is_control(line):
    code = code_part(line)
    if CONTROL_WORDS.search(code):
        return True
    if re.match(r"^\s*(end\s+)?(else\s+)?(if|unique\s+case|priority\s+case|case)\b", code):
        return True
    return bool(op_eq_ne(code) or op_relation(code))


# Units and table

def unit_files(unit):
    """Files of one unit, leaving out those that belong to a longer unit name."""
    files = [RTL / f"{unit}.sv"] + sorted(RTL.glob(f"{unit}_*.sv"))
    longer = [u for u in UNIT_TESTS if u != unit and u.startswith(unit + "_")]
    kept = []
    for path in files:
        if not path.exists() or any(path.stem == u or path.stem.startswith(u + "_") for u in longer):
            continue
        if path.stem.endswith(("_pkg", "_if")):
            continue
        head = path.read_text().splitlines()[:3]
        if any("generated" in text.lower() for text in head):
            continue
        kept.append(path)
    return kept


def read_table(path):
    with open(path, newline="") as handle:
        reader = csv.DictReader(handle, delimiter="\t")
        if reader.fieldnames != COLUMNS:
            sys.exit(f"{path}: columns must be {' '.join(COLUMNS)}")
        return list(reader)


def choose(seed, key, count):
    digest = hashlib.sha256(f"{seed}:{key}".encode()).hexdigest()
    return int(digest, 16) % count


def random_source(seed, label, directory):
    """A fixed byte stream from the seed, so shuf draws the same lines every time."""
    path = Path(directory) / f"random_{label}"
    with open(path, "wb") as out:
        for block in range(16384):
            out.write(hashlib.sha256(f"{seed}:{label}:{block}".encode()).digest())
    return path


def shuf(lines, count, source):
    if count == 0 or not lines:
        return []
    text = "".join(line + "\n" for line in lines)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input=text, capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--units", default=",".join(UNIT_TESTS),
                        help="comma-separated units, for example dvr_fft,dvr_viterbi")
    parser.add_argument("--files", default="",
                        help="comma-separated RTL file names that limit the units' files, "
                             "for example dvr_mimo_prep_qr.sv")
    parser.add_argument("--table", default=str(TABLE))
    parser.add_argument("--append", action="store_true")
    parser.add_argument("--dry-run", action="store_true", help="print the rows and write nothing")
    args = parser.parse_args()

    table = Path(args.table)
    units = [u for u in re.split(r"[,\s]+", args.units) if u]
    unknown = [u for u in units if u not in UNIT_TESTS]
    if unknown:
        sys.exit(f"no bench is mapped for {' '.join(unknown)}")
    if table.exists() and not args.append and not args.dry_run:
        sys.exit(f"{table} exists; later draws are added with --append")
    if args.append and not table.exists():
        sys.exit(f"{table} does not exist yet")
    existed = table.exists()
    rows = read_table(table) if existed else []

    # Lines already in the table are not drawn again
    taken = {(row["file"], int(row["line"])) for row in rows}
    taken |= {(row["file"], row["old"]) for row in rows}

    # Candidate lines by kind
    pool = {"control": [], "data": []}
    text_of = {}
    unit_of = {}
    only = {f for f in re.split(r"[,\s]+", args.files) if f}
    for unit in units:
        files = [path for path in unit_files(unit) if not only or path.name in only]
        if not files:
            sys.exit(f"{unit}: no RTL file to mutate")
        for path in files:
            name = str(path.relative_to(ROOT))
            conditional = 0
            for number, line in enumerate(path.read_text().splitlines(), 1):
                # Code under `ifdef (the SRAM macros) is never built by the benches
                if re.match(r"\s*`(ifdef|ifndef)\b", line):
                    conditional += 1
                elif re.match(r"\s*`endif\b", line):
                    conditional -= 1
                if conditional or (name, number) in taken or (name, line) in taken:
                    continue
                if not candidates(line):
                    continue
                key = f"{name}:{number}"
                text_of[key] = line
                unit_of[key] = unit
                pool["control" if is_control(line) else "data"].append(key)

    # Half control, half datapath
    wanted = {"control": (args.count + 1) // 2, "data": args.count // 2}
    for kind, other in (("control", "data"), ("data", "control")):
        short = wanted[kind] - len(pool[kind])
        if short > 0:
            print(f"only {len(pool[kind])} {kind} lines, {short} more from {other}", file=sys.stderr)
            wanted[kind] -= short
            wanted[other] += short
    if sum(wanted.values()) > len(pool["control"]) + len(pool["data"]):
        sys.exit("not enough mutable lines in these units")

    with tempfile.TemporaryDirectory() as scratch:
        drawn = [(kind, key) for kind in ("control", "data")
                 for key in shuf(pool[kind], wanted[kind], random_source(args.seed, kind, scratch))]

    # One fault on each line, chosen from the seed
    next_id = 1 + max((int(row["id"].lstrip("M")) for row in rows), default=0)
    new_rows = []
    for kind, key in drawn:
        name, number = key.rsplit(":", 1)
        line = text_of[key]
        options = candidates(line)
        operator, found = options[choose(args.seed, key + ":operator", len(options))]
        start, end, replacement = found[choose(args.seed, key + ":site", len(found))]
        new_rows.append({
            "id": f"M{next_id:03d}", "unit": unit_of[key], "file": name, "line": number,
            "kind": kind, "operator": operator, "old": line,
            "new": line[:start] + replacement + line[end:],
            "test": UNIT_TESTS[unit_of[key]], "waiver": "",
        })
        next_id += 1

    if args.dry_run:
        out = csv.DictWriter(sys.stdout, COLUMNS, delimiter="\t", lineterminator="\n")
        out.writerows(new_rows)
        return 0
    table.parent.mkdir(parents=True, exist_ok=True)
    with open(table, "a", newline="") as handle:
        out = csv.DictWriter(handle, COLUMNS, delimiter="\t", lineterminator="\n")
        if not existed:
            out.writeheader()
        out.writerows(new_rows)
    print(f"{len(new_rows)} rows added to {table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
