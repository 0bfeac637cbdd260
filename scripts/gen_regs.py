#!/usr/bin/env python3
# =============================================================================
# gen_regs.py : register table and C header generator
# =============================================================================
"""Writes sw/orm_regs.h from the register table below.

    gen_regs.py [--out FILE]      write the header
    gen_regs.py --check           fail when the header or the offsets and
                                  interrupt bits of orm_csr_pkg differ

The table follows the interface document, section Registers.
"""

import argparse
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
HEADER = ROOT / "sw" / "orm_regs.h"
CSR_PKG = ROOT / "rtl" / "csr" / "orm_csr_pkg.sv"

# =============================================================================
# Register table
# =============================================================================

# field: (macro name, msb, lsb, access, reset)
# register: (name, offset, fields); arrays add (count, stride)

TAPS = [("H0", 9, 0, "RW", 128), ("H1", 25, 16, "RW", 72)]

COUNTERS = [
    "RELOCK", "LOF", "MISSED", "DROP", "LOS", "BLANK", "RETRAIN", "ACQ_FAIL",
    "SLIP", "ENG_DROP", "PILOT_FAIL", "DIVERGE", "TGT_FAIL", "PILOT_ERR",
]

REGISTERS = [
    ("ID", 0x000, [("ID", 31, 0, "RO", 0x4F524D01)]),
    ("BUILD", 0x004, [("SYM_PER_CLK", 7, 0, "RO", 0),
                      ("ENGINES_PER_DIM", 15, 8, "RO", 0)]),
    ("CTRL", 0x008, [("ENABLE", 0, 0, "RW", 1),
                     ("RETRAIN", 1, 1, "W1P", 0),
                     ("CLEAR", 2, 2, "W1P", 0)]),
    ("COMMIT", 0x00C, [("REQUEST", 0, 0, "W1S", 0),
                       ("EPOCH", 5, 4, "RO", 0)]),
    ("STATUS", 0x010, [("SYNC", 1, 0, "RO", 0),
                       ("LOS", 2, 2, "RO", 0),
                       ("BLANK", 3, 3, "RO", 0),
                       ("ACQUIRED", 4, 4, "RO", 0),
                       ("RETRAINING", 5, 5, "RO", 0)]),
    ("IRQ_STATUS", 0x014, [("CAUSES", 29, 0, "W1C", 0)]),
    ("IRQ_MASK", 0x018, [("ENABLES", 29, 0, "RW", 0)]),
    ("VERSION", 0x01C, [("MINOR", 7, 0, "RO", 1),
                        ("MAJOR", 15, 8, "RO", 1)]),
    ("POWER", 0x020, [("X", 15, 0, "RO", 0),
                      ("Y", 31, 16, "RO", 0)]),
    ("IN_CFG", 0x040, [("PWR_WINDOW_LOG2", 3, 0, "RW", 6),
                       ("BLANK_RUN", 15, 8, "RW", 16)]),
    ("LOS_THR", 0x044, [("THR", 15, 0, "RW", 0x0100),
                        ("HYST", 31, 16, "RW", 0x0100)]),
    ("BLANK_THR", 0x048, [("THR", 15, 0, "RW", 0x0080)]),
    ("FRM_CFG", 0x04C, [("CORR_THR", 7, 0, "RW", 0x40),
                        ("PRBS_LEN", 12, 8, "RW", 15),
                        ("LOF_PILOT_RUN", 23, 16, "RW", 16)]),
    ("PRBS_TAPS", 0x050, [("TAPS", 30, 0, "RW", 0x6000)]),
    ("PRBS_SEED_X", 0x054, [("SEED", 30, 0, "RW", 0x2A5B)]),
    ("PRBS_SEED_Y", 0x058, [("SEED", 30, 0, "RW", 0x1C3D)]),
    ("CFO_CFG", 0x05C, [("KP", 7, 0, "RW", 0x40),
                        ("KI", 15, 8, "RW", 0xC0)]),
    ("LMS_CFG", 0x060, [("MU_ACQ_LOG2", 3, 0, "RW", 8),
                        ("MU_TRK_LOG2", 7, 4, "RW", 9),
                        ("LEAK_LOG2", 11, 8, "RW", 15),
                        ("ACQ_MAX_PASS", 15, 12, "RW", 15),
                        ("DIV_RUN", 23, 16, "RW", 32)]),
    ("MSE_THR", 0x064, [("ACQ", 15, 0, "RW", 0x0C00),
                        ("DIV", 31, 16, "RW", 0x0800)]),
    ("TRAIN_CFG", 0x068, [("THREE_TAP", 0, 0, "RW", 1)]),
    ("TRAIN_H01", 0x06C, TAPS),
    ("TRAIN_H2", 0x070, [("H2", 9, 0, "RW", 0x3D8)]),
    ("CPR_CFG", 0x074, [("SPAN", 2, 0, "RW", 2),
                        ("OUTLIER_THR", 29, 16, "RW", 0x1000)]),
    ("CPR_WEIGHT0", 0x078, [(f"W{n}", 8 * n + 7, 8 * n, "RW", w)
                            for n, w in enumerate((255, 41, 8, 0))]),
    ("CPR_WEIGHT1", 0x07C, [("W4", 7, 0, "RW", 0)]),
    ("CPR_THR", 0x080, [("ENERGY", 15, 0, "RW", 0x0100),
                        ("PILOT_ERR", 31, 16, "RW", 0x1000)]),
    ("TGT_CFG", 0x084, [("LS_MODE", 0, 0, "RW", 1),
                        ("THREE_TAP", 1, 1, "RW", 1),
                        ("BM_GAIN", 15, 8, "RW", 16)]),
    ("TGT_H01", 0x088, TAPS, 4, 8),
    ("TGT_H2", 0x08C, [("H2", 9, 0, "RW", 0x3D8),
                       ("NVAR", 31, 16, "RW", 0x0400)], 4, 8),
    ("LLR_CFG", 0x0A8, [("SCALE", 7, 0, "RW", 0x40)]),
    ("TRK_CFG", 0x0AC, [("DD_EN", 0, 0, "RW", 1),
                        ("MU_DD_LOG2", 7, 4, "RW", 10)]),
    ("PCHK_CFG", 0x0B0, [("PHASE_THR", 13, 0, "RW", 0x1555),
                         ("MID_WEIGHT", 23, 16, "RW", 5)]),
    ("SNR_FLOOR", 0x0C0, [("X", 15, 0, "RW", 0x8000),
                          ("Y", 31, 16, "RW", 0x8000)]),
    ("CNT", 0x100, [("COUNT", 31, 0, "RO", 0)], len(COUNTERS), 4),
    ("SF_CNT", 0x140, [("COUNT", 15, 0, "RO", 0)], len(COUNTERS), 4),
    ("SF_SEQ", 0x180, [("SEQ", 15, 0, "RL", 0),
                       ("SNR_VALID_X", 16, 16, "RL", 0),
                       ("SNR_VALID_Y", 17, 17, "RL", 0)]),
    ("SF_SNR", 0x184, [("X", 15, 0, "RO", 0),
                       ("Y", 31, 16, "RO", 0)]),
    ("SF_THR", 0x1C0, [("THR", 15, 0, "RW", 0xFFFF)], len(COUNTERS), 4),
]

IRQ_CAUSES = [
    "LOF", "LOCK", "LOS", "BLANK", "DROP", "RETRAIN", "SLIP", "ENG_DROP", "COMMIT",
    "ACQ_FAIL", "DIVERGE", "TGT_FAIL", "SNAP", "SNR_X", "SNR_Y",
]
IRQ_THR_BASE = 16

# names of the array registers' elements
ELEMENTS = {"TGT_H01": None, "TGT_H2": None, "CNT": COUNTERS, "SF_CNT": COUNTERS,
            "SF_THR": COUNTERS}

# =============================================================================
# Header text
# =============================================================================

RULE = "=" * 77


def ruled(title):
    return [f"/* {RULE}", f" * {title}", f" * {RULE}", " */", ""]


def mask(msb, lsb):
    return ((1 << (msb + 1)) - 1) ^ ((1 << lsb) - 1)


def reset_value(fields):
    value = 0
    for _, msb, lsb, _, reset in fields:
        value |= (reset << lsb) & mask(msb, lsb)
    return value


def define(name, value, width=36):
    return f"#define {name:<{width}} {value}"


def header_text():
    lines = ruled("orm_regs.h : Ormoc-MLSE register map, generated by gen_regs.py") + [
        "#ifndef ORM_REGS_H",
        "#define ORM_REGS_H",
        "",
    ]

    lines += ruled("Register offsets, bytes from the block base")
    for entry in REGISTERS:
        name, offset = entry[0], entry[1]
        if len(entry) == 3:
            lines.append(define(f"ORM_{name}", f"0x{offset:03X}u"))
            continue
        count, stride = entry[3], entry[4]
        letter = "d" if ELEMENTS[name] is None else "k"
        lines.append(define(f"ORM_{name}({letter})",
                            f"(0x{offset:03X}u + {stride}u * (unsigned)({letter}))"))
        for index, element in enumerate(ELEMENTS[name] or []):
            lines.append(define(f"ORM_{name}_{element}", f"0x{offset + stride * index:03X}u"))
    lines.append("")

    lines += ruled("Indices")
    for index, element in enumerate(COUNTERS):
        lines.append(define(f"ORM_K_{element}", f"{index}u"))
    lines.append(define("ORM_NUM_CNT", f"{len(COUNTERS)}u"))
    for index, dim in enumerate(["XI", "XQ", "YI", "YQ"]):
        lines.append(define(f"ORM_DIM_{dim}", f"{index}u"))
    lines.append(define("ORM_NUM_DIM", "4u"))
    for index, state in enumerate(["HUNT", "VERIFY", "LOCK", "FLYWHEEL"]):
        lines.append(define(f"ORM_SYNC_{state}", f"{index}u"))
    lines.append("")

    lines += ruled("Field shifts and masks, masks in register position")
    lines.append(define("ORM_FIELD(value, name)",
                        "(((unsigned)(value) << name##_SHIFT) & name##_MASK)"))
    lines.append(define("ORM_GET(reg, name)", "(((unsigned)(reg) & name##_MASK) >> name##_SHIFT)"))
    lines.append(define("ORM_ID_VALUE", "0x4F524D01u"))
    version = next(entry for entry in REGISTERS if entry[0] == "VERSION")
    lines.append(define("ORM_VERSION_VALUE", f"0x{reset_value(version[2]):08X}u"))
    lines.append("")
    for entry in REGISTERS:
        name, fields = entry[0], entry[2]
        if name == "ID":
            continue
        for field, msb, lsb, access, _ in fields:
            lines.append(define(f"ORM_{name}_{field}_SHIFT", f"{lsb}"))
            lines.append(define(f"ORM_{name}_{field}_MASK", f"0x{mask(msb, lsb):08X}u"))
        lines.append("")

    lines += ruled("Interrupt causes of IRQ_STATUS (write 1 to clear) and IRQ_MASK")
    for bit, cause in enumerate(IRQ_CAUSES):
        lines.append(define(f"ORM_IRQ_{cause}", f"0x{1 << bit:08X}u"))
    lines.append(define("ORM_IRQ_THR(k)", f"(1u << ({IRQ_THR_BASE}u + (unsigned)(k)))"))
    for index, element in enumerate(COUNTERS):
        lines.append(define(f"ORM_IRQ_THR_{element}", f"0x{1 << (IRQ_THR_BASE + index):08X}u"))
    every = (1 << len(IRQ_CAUSES)) - 1
    every |= ((1 << len(COUNTERS)) - 1) << IRQ_THR_BASE
    lines.append(define("ORM_IRQ_ALL", f"0x{every:08X}u"))
    lines.append("")

    lines += ruled("Reset values of the writable registers")
    for entry in REGISTERS:
        name, fields = entry[0], entry[2]
        if any(access in ("RW", "W1S", "W1C", "W1P") for _, _, _, access, _ in fields):
            lines.append(define(f"ORM_{name}_RESET", f"0x{reset_value(fields):08X}u"))
    lines.append("")
    lines.append("#endif /* ORM_REGS_H */")
    return "\n".join(lines) + "\n"

# =============================================================================
# Check against the register package
# =============================================================================


def package_problems():
    text = CSR_PKG.read_text()
    problems = []
    offsets = {m.group(1): int(m.group(2), 16) for m in
               re.finditer(r"ADDR_(\w+)\s*=\s*12'h([0-9A-Fa-f]+)", text)}
    table = {entry[0]: entry[1] for entry in REGISTERS}
    for name in sorted(set(offsets) | set(table)):
        if offsets.get(name) != table.get(name):
            problems.append(f"offset of {name}: package {offsets.get(name)}, table {table.get(name)}")
    bits = {m.group(1): int(m.group(2)) for m in
            re.finditer(r"localparam int IRQ_(\w+)\s*=\s*(\d+);", text)}
    for bit, cause in enumerate(IRQ_CAUSES[:IRQ_CAUSES.index("SNAP")]):
        if bits.get(cause) != bit:
            problems.append(f"IRQ_{cause}: package {bits.get(cause)}, table {bit}")
    if bits.get("MON") != IRQ_CAUSES.index("SNAP"):
        problems.append(f"IRQ_MON: package {bits.get('MON')}, table {IRQ_CAUSES.index('SNAP')}")
    if bits.get("W") != IRQ_THR_BASE + len(COUNTERS):
        problems.append(f"IRQ_W: package {bits.get('W')}, table {IRQ_THR_BASE + len(COUNTERS)}")
    version = {m.group(1): int(m.group(2)) for m in
               re.finditer(r"localparam int VERSION_(\w+)\s*=\s*(\d+);", text)}
    for field, _, _, _, reset in next(e for e in REGISTERS if e[0] == "VERSION")[2]:
        if version.get(field) != reset:
            problems.append(f"VERSION_{field}: package {version.get(field)}, table {reset}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--out", type=pathlib.Path, default=HEADER)
    parser.add_argument("--check", action="store_true")
    args = parser.parse_args()

    text = header_text()
    if not args.check:
        args.out.write_text(text)
        return 0

    problems = package_problems()
    if HEADER.read_text() != text:
        problems.append(f"{HEADER.relative_to(ROOT)} differs from the table, run gen_regs.py")
    for problem in problems:
        print(f"gen_regs: {problem}", file=sys.stderr)
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
