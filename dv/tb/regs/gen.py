#!/usr/bin/env python3
"""Register table for the register block testbench, taken from sw/gen_regs.py."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[3] / "sw"))
import gen_regs  # noqa: E402


def options(args):
    values = dict(a.split("=", 1) for a in args if "=" in a)
    return int(values.get("chains", 4)), int(values.get("streams", 4))


def reset_of(fld, chains, streams):
    if fld.reset is gen_regs.BUILD_CHAINS:
        return chains
    if fld.reset is gen_regs.BUILD_STREAMS:
        return streams
    if fld.reset is gen_regs.BUILD_MASK:
        return (1 << chains) - 1
    if isinstance(fld.reset, tuple):
        raise ValueError(f"{fld.name}: unknown build reset {fld.reset}")
    return fld.reset


def implemented(reg, fld, chains):
    # Chain mask bits of absent chains read 0 and ignore writes
    if reg.name == "CTRL" and fld.name == "CHAIN_MASK":
        return ((1 << chains) - 1) << fld.lsb
    return fld.mask


def main():
    outdir = Path(sys.argv[1])
    outdir.mkdir(parents=True, exist_ok=True)
    chains, streams = options(sys.argv[2:])
    gen_regs.check()

    reg_lines = []
    field_lines = []
    for reg in gen_regs.REGISTERS:
        value = 0
        masks = {access: 0 for access in gen_regs.ACCESS}
        for fld in reg.fields:
            bits = implemented(reg, fld, chains)
            value |= (reset_of(fld, chains, streams) << fld.lsb) & bits
            masks[fld.access] |= bits
            field_lines.append(f"{reg.name} {fld.name} {fld.lsb} {fld.width} {fld.access} "
                               f"{reset_of(fld, chains, streams):x} {fld.cfg or '-'}")
        reg_lines.append(f"{reg.name} {reg.offset:03x} {value:08x} {masks['RO']:08x} {masks['RW']:08x} "
                         f"{masks['W1C']:08x} {masks['W1P']:08x}")

    (outdir / "regs.txt").write_text("\n".join(reg_lines) + "\n")
    (outdir / "fields.txt").write_text("\n".join(field_lines) + "\n")


if __name__ == "__main__":
    main()
