#!/usr/bin/env python3
"""Dover-RX register and status record map; writes sw/dvr_regs.h and doc/registers.rst."""

import argparse
import re
import sys
from dataclasses import dataclass, field
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
GENERATOR = "sw/gen_regs.py"
DATA_WIDTH = 32
ADDR_WIDTH = 12


@dataclass
class Field:
    name: str
    lsb: int
    width: int
    access: str
    reset: object
    description: str
    cfg: str = ""

    @property
    def msb(self):
        return self.lsb + self.width - 1

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb


@dataclass
class Register:
    name: str
    offset: int
    description: str
    fields: list = field(default_factory=list)


# Build-dependent reset values: text for the tables and a C expression in the
# build parameters for the header
BUILD_CHAINS = ("NUM_CHAINS", "(num_chains)")
BUILD_STREAMS = ("NUM_STREAMS", "(num_streams)")
BUILD_MASK = ("all build chains", "((1u << (num_chains)) - 1u)")

ACCESS = {
    "RO": "read only, writes fail with PSLVERR",
    "RW": "read and write",
    "W1C": "read, write 1 to clear",
    "W1P": "write 1 for a one-cycle pulse, reads 0",
}

IRQ_FIELDS = [
    ("RECORD", 0, "the last word of a status record entered the output buffer"),
    ("HDR_CRC", 1, "a record with cause 2 (header CRC) entered the output buffer"),
    ("PAY_CRC", 2, "a record with a failed payload CRC entered the output buffer"),
    ("ABORT", 3, "a record with cause 1 or 3 to 8 entered the output buffer"),
    ("TRUNCATED", 4, "a record flagged truncated entered the output buffer"),
    ("LOST_DET", 5, "a detection was lost for lack of a table entry or record space"),
    ("DROPPED", 6, "a sample set was dropped by the strobe rule"),
    ("FFT_OVERFLOW", 7, "an FFT burst overflowed"),
]


def counter(name, offset, description):
    return Register(name, offset, description, [
        Field("COUNT", 0, 32, "RO", 0, "event count, saturates at 0xFFFFFFFF"),
    ])


REGISTERS = [
    Register("ID", 0x000, "Build identification", [
        Field("CHAINS", 0, 4, "RO", BUILD_CHAINS, "receive chains in this build (NUM_CHAINS)"),
        Field("STREAMS", 4, 4, "RO", BUILD_STREAMS, "spatial streams in this build (NUM_STREAMS)"),
        Field("VERSION", 8, 8, "RO", 0x01, "register map version"),
        Field("MAGIC", 16, 16, "RO", 0x4456, "fixed identifier (ASCII \"DV\")"),
    ]),
    Register("CTRL", 0x004, "Receiver enable and mode", [
        Field("ENABLE", 0, 1, "RW", 0, "1 lets the receiver search and receive", "enable"),
        Field("NARROW", 1, 1, "RW", 0, "1 selects narrow mode (10 MS/s after decimation)", "narrow"),
        Field("CHAIN_MASK", 4, 4, "RW", BUILD_MASK,
              "enabled chains, chain 0 in bit 4; bits of absent chains read 0", "chain_mask"),
    ]),
    Register("STATUS", 0x008, "Receiver state", [
        Field("ARMED", 0, 1, "RO", 0,
              "the arming conditions of Microarchitecture, Packet detection hold (enable, a "
              "chain enabled, nothing on air, a free table entry, record space). Detection is "
              "still held, with ARMED set, during the 64-set DC start after the first enable or "
              "a chain enable and while it waits to re-arm after an acquisition timeout"),
        Field("ON_AIR", 1, 1, "RO", 0, "a packet is receiving samples"),
        Field("IN_FLIGHT", 2, 3, "RO", 0, "packet table entries in use (0 to 4)"),
        Field("GAIN", 8, 7, "RO", 64, "gain index currently driven on rf_gain"),
        Field("OUT_WORDS", 16, 12, "RO", 0, "32-bit words held in the output buffer (0 to 2048)"),
    ]),
    Register("CNT_CTRL", 0x00C, "Counter control", [
        Field("CLEAR", 0, 1, "W1P", 0, "writing 1 clears every counter"),
    ]),
    Register("DET", 0x010, "Packet detection", [
        Field("THRESHOLD", 0, 8, "RW", 0x80,
              "normalized delay correlation threshold, units of 1/256", "det_threshold"),
        Field("PLATEAU", 8, 8, "RW", 32,
              "samples above the threshold that qualify a plateau", "det_plateau"),
    ]),
    Register("AGC", 0x014, "Gain control", [
        Field("TARGET", 0, 8, "RW", 20,
              "target mean power per chain, dB below full scale", "agc_target"),
        Field("SEARCH_GAIN", 8, 7, "RW", 64, "gain index while searching", "agc_search_gain"),
        Field("SAT_STEP", 16, 8, "RW", 20, "gain step down on saturation, dB", "sat_step"),
    ]),
    Register("ACQ", 0x018, "Acquisition", [
        Field("WINDOW", 0, 8, "RW", 24,
              "acquisition search window from detection, units of 16 samples", "acq_window"),
        Field("FINE_FRACTION", 8, 4, "RW", 8,
              "fine timing fraction of the matched-filter peak, units of 1/16", "fine_fraction"),
    ]),
    Register("PKT", 0x01C, "Packet supervision", [
        Field("PREEMPT_MARGIN", 0, 8, "RW", 6,
              "power rise over the locked level that preempts, dB", "preempt_margin"),
        Field("LOSS_THRESHOLD", 8, 8, "RW", 10,
              "signal loss level below the locked level, dB", "loss_threshold"),
        Field("LOSS_TIME", 16, 8, "RW", 10,
              "time below the loss level that closes a packet, units of 16 samples", "loss_time"),
        Field("WATCHDOG_MARGIN", 24, 8, "RW", 4,
              "watchdog margin past the duration the header implies, units of 80 samples",
              "watchdog_margin"),
    ]),
    Register("CHEST", 0x020, "Channel estimation", [
        Field("SMOOTH_SNR", 0, 8, "RW", 20,
              "smoothing is applied below this legacy SNR estimate, dB", "smooth_snr"),
    ]),
    Register("IRQ_STATUS", 0x030, "Interrupt status",
             [Field(n, b, 1, "W1C", 0, d) for n, b, d in IRQ_FIELDS]),
    Register("IRQ_ENABLE", 0x034, "Interrupt enable, one bit per IRQ_STATUS bit",
             [Field(n, b, 1, "RW", 0, "enables IRQ_STATUS." + n) for n, b, _ in IRQ_FIELDS]),
    counter("CNT_DET", 0x040, "Accepted detections (packet table entries taken)"),
    counter("CNT_RECORD", 0x044, "Status records written to the output buffer"),
    counter("CNT_ACQ_TIMEOUT", 0x048, "Records with cause 1 (acquisition timeout)"),
    counter("CNT_HDR_CRC", 0x04C, "Records with cause 2 (header CRC)"),
    counter("CNT_UNSUPPORTED", 0x050, "Records with cause 3 (unsupported)"),
    counter("CNT_PREEMPT", 0x054, "Records with cause 4 (preempted)"),
    counter("CNT_SIG_LOST", 0x058, "Records with cause 5 (signal lost)"),
    counter("CNT_PKT_TIMEOUT", 0x05C, "Records with cause 6 (packet timeout)"),
    counter("CNT_DISABLED", 0x060, "Records with cause 7 (disabled)"),
    counter("CNT_INTERNAL", 0x064, "Records with cause 8 (internal)"),
    counter("CNT_PAY_CRC", 0x068, "Records whose payload CRC was checked and failed"),
    counter("CNT_TRUNC", 0x06C, "Records flagged truncated"),
    counter("CNT_LOST_DET", 0x070, "Detections lost for lack of a table entry or record space"),
    counter("CNT_LONG_PLATEAU", 0x074, "Plateaus rejected for lasting longer than the short training"),
    counter("CNT_FFT_OVF", 0x078, "FFT bursts with an overflow"),
    counter("CNT_DROP", 0x07C, "Sample sets dropped by the strobe rule"),
] + [
    counter(f"CNT_SAT{chain}", 0x080 + 4 * chain,
            f"Sample sets with chain {chain} I or Q at a full-scale code (0 if the chain is absent)")
    for chain in range(4)
]

CAUSES = [
    (0, "NONE", "none", "the packet decoded to its end"),
    (1, "ACQ_TIMEOUT", "acquisition timeout", "no fine timing within the acquisition window"),
    (2, "HDR_CRC", "header CRC", "the header CRC-8 failed"),
    (3, "UNSUPPORTED", "unsupported", "the header names a mode this build or configuration cannot receive"),
    (4, "PREEMPTED", "preempted", "a stronger preamble was detected during the packet"),
    (5, "SIGNAL_LOST", "signal lost", "power stayed below the loss level for the loss time"),
    (6, "PKT_TIMEOUT", "packet timeout", "the packet outlasted its expected duration plus the margin"),
    (7, "DISABLED", "disabled", "ENABLE was cleared, or NARROW or CHAIN_MASK changed, while on air"),
    (8, "INTERNAL", "internal", "an FD buffer slot was not free when the FFT needed it"),
]

# Status record fields: word, name, lsb, width, description
RECORD = [
    (0, "SEQ", 0, 16, "sequence number, counts records from 0 after reset, wraps"),
    (0, "CAUSE", 16, 4, "cause code"),
    (0, "HDR_CRC_OK", 20, 1, "header CRC-8 passed"),
    (0, "PAY_CRC_OK", 21, 1, "payload CRC-32 passed (valid when PAY_CRC_CHECKED)"),
    (0, "PAY_CRC_CHECKED", 22, 1, "payload decoded to its end and its CRC-32 checked"),
    (0, "TRUNCATED", 23, 1, "payload cut short because the output buffer was full"),
    (0, "MARK", 28, 4, "0xA, marks word 0"),
    (1, "DET_TIME", 0, 32, "clock cycle of the detection, counted from 0 after reset, wraps"),
    (2, "LENGTH", 0, 12, "header LENGTH"),
    (2, "MCS", 12, 4, "header MCS"),
    (2, "NSS_M1", 16, 2, "header number of streams minus 1"),
    (2, "SGI", 18, 1, "header short guard bit"),
    (2, "BF", 19, 1, "header beamformed bit"),
    (2, "LDPC", 20, 1, "header LDPC bit"),
    (2, "STBC", 21, 1, "header STBC bit"),
    (2, "BW40", 22, 1, "header 40 MHz bit"),
    (2, "SEED", 23, 7, "header scrambler seed"),
    (3, "BYTES", 0, 13, "payload bytes delivered on the stream"),
    (3, "DATA_SYMS", 16, 16, "data symbols received"),
    (4, "RSSI0", 0, 8, "RSSI chain 0, signed dB, 0x80 if absent or disabled"),
    (4, "RSSI1", 8, 8, "RSSI chain 1"),
    (4, "RSSI2", 16, 8, "RSSI chain 2"),
    (4, "RSSI3", 24, 8, "RSSI chain 3"),
    (5, "SINR0", 0, 8, "mean SINR stream 0, unsigned, 0.25 dB, 0 if unused"),
    (5, "SINR1", 8, 8, "mean SINR stream 1"),
    (5, "SINR2", 16, 8, "mean SINR stream 2"),
    (5, "SINR3", 24, 8, "mean SINR stream 3"),
    (6, "CFO", 0, 32, "carrier offset, signed, units of fs / 2^24"),
    (7, "SCO", 0, 16, "sample clock offset, signed, units of 2^-24"),
    (7, "SLIPS", 16, 8, "net sample slips, signed"),
    (7, "GAIN", 24, 7, "gain index at lock"),
]
RECORD_WORDS = 8
RECORD_MARK = 0xA


def check():
    offsets = set()
    names = set()
    for reg in REGISTERS:
        if reg.offset % 4:
            raise ValueError(f"{reg.name}: offset 0x{reg.offset:03X} is not word aligned")
        if reg.offset >= 1 << ADDR_WIDTH:
            raise ValueError(f"{reg.name}: offset 0x{reg.offset:03X} is outside the APB window")
        if reg.offset in offsets:
            raise ValueError(f"{reg.name}: offset 0x{reg.offset:03X} is used twice")
        if reg.name in names:
            raise ValueError(f"{reg.name}: name is used twice")
        offsets.add(reg.offset)
        names.add(reg.name)
        used = 0
        for fld in reg.fields:
            if fld.width < 1 or fld.msb >= DATA_WIDTH:
                raise ValueError(f"{reg.name}.{fld.name}: bits {fld.msb}:{fld.lsb} do not fit")
            if used & fld.mask:
                raise ValueError(f"{reg.name}.{fld.name}: overlaps another field")
            if fld.access not in ACCESS:
                raise ValueError(f"{reg.name}.{fld.name}: unknown access {fld.access}")
            if isinstance(fld.reset, int) and fld.reset >> fld.width:
                raise ValueError(f"{reg.name}.{fld.name}: reset value does not fit")
            used |= fld.mask
    words = {}
    for word, name, lsb, width, _ in RECORD:
        if not 0 <= word < RECORD_WORDS or lsb + width > DATA_WIDTH:
            raise ValueError(f"record {name}: outside word {word}")
        mask = ((1 << width) - 1) << lsb
        if words.get(word, 0) & mask:
            raise ValueError(f"record {name}: overlaps another field")
        words[word] = words.get(word, 0) | mask


def check_cfg(package):
    """Every configuration field must match the cfg_t member of the same name."""
    text = package.read_text()
    end = re.search(r"\}\s*cfg_t;", text)
    if not end:
        raise ValueError(f"{package}: no cfg_t")
    body = text[text.rfind("typedef struct packed {", 0, end.start()):end.start()]
    consts = {"MAX_CHAINS": 4, "GAIN_W": 7}
    members = {}
    for line in body.splitlines():
        match = re.match(r"\s*logic\s*(?:\[([^:\]]+):0\])?\s*(\w+);", line)
        if match:
            bound, name = match.groups()
            if bound is None:
                members[name] = 1
            else:
                expr = bound
                for const, value in consts.items():
                    expr = expr.replace(const, str(value))
                members[name] = int(eval(expr, {"__builtins__": {}})) + 1
    cfg_fields = {f.cfg: f for r in REGISTERS for f in r.fields if f.cfg}
    for name, fld in cfg_fields.items():
        if members.get(name) != fld.width:
            raise ValueError(f"cfg_t.{name} does not match {fld.name} ({fld.width} bits)")
    for name in members:
        if name not in cfg_fields:
            raise ValueError(f"cfg_t.{name} has no register field")


def reset_text(fld):
    if isinstance(fld.reset, tuple):
        return fld.reset[0]
    if fld.width == 1:
        return str(fld.reset)
    return f"0x{fld.reset:X}"


def register_reset(reg):
    value = 0
    for fld in reg.fields:
        if isinstance(fld.reset, tuple):
            return None
        value |= fld.reset << fld.lsb
    return value


def bits_text(msb, lsb):
    return f"{msb}:{lsb}" if msb != lsb else f"{lsb}"


def table(header, rows):
    widths = [max(len(str(x)) for x in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * w for w in widths)
    lines = [rule, "  ".join(str(h).ljust(w) for h, w in zip(header, widths)).rstrip(), rule]
    for row in rows:
        lines.append("  ".join(str(c).ljust(w) for c, w in zip(row, widths)).rstrip())
    lines.append(rule)
    return lines


def write_rst(path):
    out = [f".. Generated by {GENERATOR} from its register map; do not edit.", "",
           ":orphan:", ""]

    out += [".. registers-start", ""]
    rows = []
    for reg in REGISTERS:
        reset = register_reset(reg)
        rows.append((f"0x{reg.offset:03X}", reg.name, "build" if reset is None else f"0x{reset:08X}",
                     reg.description))
    out += ["Register summary", "~~~~~~~~~~~~~~~~", ""]
    out += table(("Offset", "Register", "Reset", "Description"), rows)
    out += ["", "Access types: " + ", ".join(f"{a} ({d})" for a, d in ACCESS.items()) + ".", ""]

    for reg in REGISTERS:
        if reg.name.startswith("CNT_") and reg.name != "CNT_CTRL":
            continue
        title = f"{reg.name} (0x{reg.offset:03X})"
        out += [title, "~" * len(title), "", reg.description + ".", ""]
        rows = [(bits_text(f.msb, f.lsb), f.name, f.access, reset_text(f), f.description)
                for f in reg.fields]
        out += table(("Bits", "Field", "Access", "Reset", "Description"), rows)
        out.append("")

    title = "Counters (0x040 to 0x08C)"
    out += [title, "~" * len(title), "",
            "Every counter is one 32-bit RO field COUNT in bits 31:0, reset to 0.", ""]
    rows = [(f"0x{r.offset:03X}", r.name, r.description)
            for r in REGISTERS if r.name.startswith("CNT_") and r.name != "CNT_CTRL"]
    out += table(("Offset", "Counter", "Counts"), rows)
    out += ["", ".. registers-end", ""]

    out += [".. record-start", ""]
    rows = [(w, bits_text(lsb + width - 1, lsb), name, desc) for w, name, lsb, width, desc in RECORD]
    out += table(("Word", "Bits", "Field", "Content"), rows)
    out += ["", "Bits not listed are 0.", ""]
    rows = [(code, text, desc) for code, _, text, desc in CAUSES]
    out += table(("Cause", "Name", "Raised when"), rows)
    out += ["", ".. record-end"]
    path.write_text("\n".join(out) + "\n")


def write_header(path):
    out = [f"/* Generated by {GENERATOR} from its register map; do not edit. */",
           "#ifndef DVR_REGS_H", "#define DVR_REGS_H", ""]

    def define(name, value):
        out.append(f"#define {name:<40} {value}")

    for reg in REGISTERS:
        out.append(f"/* {reg.description} */")
        define(f"DVR_{reg.name}_OFFSET", f"0x{reg.offset:03X}u")
        reset = register_reset(reg)
        if reset is not None:
            define(f"DVR_{reg.name}_RESET", f"0x{reset:08X}u")
        for fld in reg.fields:
            base = f"DVR_{reg.name}_{fld.name}"
            define(base + "_SHIFT", f"{fld.lsb}u")
            define(base + "_MASK", f"0x{fld.mask:08X}u")
            if isinstance(fld.reset, tuple):
                define(base + "_RESET(num_chains, num_streams)", fld.reset[1])
        out.append("")

    out.append("/* Status record */")
    define("DVR_RECORD_WORDS", f"{RECORD_WORDS}u")
    define("DVR_RECORD_MARK", f"0x{RECORD_MARK:X}u")
    define("DVR_RSSI_ABSENT", "0x80u")
    for word, name, lsb, width, _ in RECORD:
        base = f"DVR_REC_W{word}_{name}"
        define(base + "_SHIFT", f"{lsb}u")
        define(base + "_MASK", f"0x{((1 << width) - 1) << lsb:08X}u")
    out.append("")
    out.append("/* Record causes */")
    for code, name, _, _ in CAUSES:
        define(f"DVR_CAUSE_{name}", f"{code}u")
    out += ["", "#endif"]
    path.write_text("\n".join(out) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--header", default=str(ROOT / "sw" / "dvr_regs.h"))
    parser.add_argument("--rst", default=str(ROOT / "doc" / "registers.rst"))
    parser.add_argument("--package", default=str(ROOT / "rtl" / "dvr_pkg.sv"))
    args = parser.parse_args()

    check()
    check_cfg(Path(args.package))
    write_header(Path(args.header))
    write_rst(Path(args.rst))


if __name__ == "__main__":
    try:
        main()
    except ValueError as error:
        sys.exit(f"gen_regs: {error}")
