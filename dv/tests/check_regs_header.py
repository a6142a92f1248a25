#!/usr/bin/env python3
"""Check the C register header against the package and the interface document."""

import argparse
import re
import sys
from pathlib import Path

import regs_header_check as harness

ROOT = Path(__file__).resolve().parents[2]
PREFIX = "RBL_PSM_"
GUARD = "RBL_PSM_REGS_H"

# Package constants that the header carries under the same name
PKG_NAME = re.compile(r"^(ADDR_(?!W$)\w+|RST_\w+|CNT_\w+|IRQ_\w+|NUM_COUNTERS|NUM_IRQS|ID_VALUE"
                      r"|MAX_CLASSES|MAX_DOMAINS)$")
PKG_ENUMS = ("psm_state_e", "wake_cause_e", "psm_mode_e", "pwr_target_e")

# The package holds the nominal ratio as one 15.32 value, the header as two fields
PKG_SPLIT = {
    "RST_RATIO_INT": "RATIO_NOMINAL_SW[RATIO_SW_W-1:RATIO_SW_FRAC_W]",
    "RST_RATIO_FRAC": "RATIO_NOMINAL_SW[RATIO_SW_FRAC_W-1:0]",
}

# Header reset macro of each field whose reset the interface document gives and
# that is not 0. Fields that reset to 0 have no macro.
FIELD_RESET = {
    "T_HOLD.FRAMES": "RST_T_HOLD",
    "T_AWARE.FRAMES": "RST_T_AWARE",
    "T_LOWPOWER.FRAMES": "RST_T_LOWPOWER",
    "T_SLEEP.FRAMES": "RST_T_SLEEP",
    "T_LISTEN.FRAMES": "RST_T_LISTEN",
    "RETRY.INTERVAL": "RST_RETRY_INTERVAL",
    "RETRY.LIMIT": "RST_RETRY_LIMIT",
    "GUARD.CYCLES": "RST_GUARD",
    "WARMUP.CYCLES": "RST_WARMUP",
    "GAP.CYCLES": "RST_GAP",
    "EST_GAIN.KP": "RST_KP",
    "EST_GAIN.KI": "RST_KI",
    "EST_OUTLIER.THRESH": "RST_OUTLIER_THRESH",
    "EST_OUTLIER.RUN": "RST_OUTLIER_RUN",
    "EST_LOCK.BOUND": "RST_LOCK_BOUND",
    "EST_LOCK.RUN": "RST_LOCK_RUN",
    "RATIO_INT.INT": "RST_RATIO_INT",
    "RATIO_FRAC.FRAC": "RST_RATIO_FRAC",
    "DRIFT_GUARD.CYCLES": "RST_DRIFT_GUARD",
    "WDOG.THRESH": "RST_WDOG_THRESH",
    "WDOG.RUN": "RST_WDOG_RUN",
    "THRESH.OCC": "RST_THRESH",
    "TIMEOUT.CYCLES": "RST_TIMEOUT",
    "LOCK_TIME.CYCLES": "RST_LOCK_TIME",
}

# Codes that the document gives in prose and the package has no constant for
# (CTRL.MODE: 3 none)
DOC_CODES = {"MODE_NONE": 3}

# ID reads its value, which the header gives as ID_VALUE
ID_FIELD = "ID.ID"


def simple_tables(text):
    """Yield each reStructuredText simple table as a list of rows of cells."""
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if not re.fullmatch(r"=+( +=+)+", lines[index].rstrip()):
            index += 1
            continue
        spans = [m.span() for m in re.finditer(r"=+", lines[index])]
        rules = 0
        rows = []
        index += 1
        while index < len(lines) and rules < 2:
            line = lines[index]
            if re.fullmatch(r"=+( +=+)+", line.rstrip()):
                rules += 1
            elif line.strip():
                cells = []
                for number, (start, end) in enumerate(spans):
                    stop = len(line) if number == len(spans) - 1 else spans[number + 1][0]
                    cells.append(line[start:stop].strip())
                rows.append(cells)
            index += 1
        yield rows


def number(text):
    match = re.search(r"\b(0x[0-9A-Fa-f_]+|\d[\d,]*\d|\d)\b", text)
    if not match:
        return None
    token = match.group(1).replace(",", "").replace("_", "")
    return int(token, 16) if token.startswith("0x") else int(token)


def document_fields(text):
    """Return register offsets, array strides and fields from the register tables."""
    registers = {}
    fields = []
    for rows in simple_tables(text):
        if not rows or rows[0][:5] != ["Offset", "Register", "Bits", "Field", "Access"]:
            continue
        current = None
        for cells in rows[1:]:
            offset, register, bits, field, access, meaning = cells[:6]
            if offset and offset != "\\":
                name = re.sub(r"\[\w\]", "", register)
                array = re.fullmatch(r"(0x[0-9A-Fa-f]+) \+ (\d+)\w", offset)
                base = int(array.group(1) if array else offset, 16)
                stride = int(array.group(2)) if array else 0
                registers[name] = (base, stride)
                current = name
            if field:
                high, _, low = bits.partition(":")
                high = int(high)
                low = int(low) if low else high
                fields.append({"name": f"{current}.{field}", "low": low, "high": high,
                               "access": access, "meaning": meaning})
            elif meaning and fields:
                fields[-1]["meaning"] += " " + meaning
    return registers, fields


def expectations(registers, fields):
    """Header macros with the values the interface document gives them."""
    expect = {}
    for name, (base, stride) in registers.items():
        if stride:
            expect[f"ADDR_{name}_BASE"] = base
            for index in range(4):
                expect[f"ADDR_{name}({index})"] = base + stride * index
        else:
            expect[f"ADDR_{name}"] = base
    for field in fields:
        macro = field["name"].replace(".", "_")
        width = field["high"] - field["low"] + 1
        expect[f"{macro}_SHIFT"] = field["low"]
        expect[f"{macro}_MASK"] = ((1 << width) - 1) << field["low"]
        if field["name"] == ID_FIELD:
            expect["ID_VALUE"] = number(field["meaning"])
        elif field["access"] in ("RW", "W1C"):
            reset = number(field["meaning"])
            if reset is None:
                sys.exit(f"no reset value for {field['name']} in the interface document")
            if field["name"] in FIELD_RESET:
                expect[FIELD_RESET[field["name"]]] = reset
            elif reset != 0:
                sys.exit(f"no header reset macro known for {field['name']}")
    for name, value in DOC_CODES.items():
        expect[name] = value
    return expect


def write_sources(out, header, pkg_names, doc_expect):
    (out / "regs_header_check.c").write_text(
        harness.c_source("check_regs_header.py", header, PREFIX, pkg_names, doc_expect))
    checks = []
    for name in pkg_names:
        expr = PKG_SPLIT.get(name, name)
        expr = re.sub(r"\b([A-Z]\w*)\b", r"rbl_psm_pkg::\1", expr)
        checks.append(f'    failures += hdr_check("{PREFIX}{name}", 64\'({expr}));')
    (out / "regs_header_check.sv").write_text(
        harness.sv_source("check_regs_header.py", "regs_header_check", checks))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--header", type=Path, default=ROOT / "sw" / "rbl_psm_regs.h")
    parser.add_argument("--package", type=Path, default=ROOT / "rtl" / "rbl_psm_pkg.sv")
    parser.add_argument("--interface", type=Path, default=ROOT / "doc" / "interface.rst")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "regs_header")
    args = parser.parse_args()
    header = args.header.resolve()
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)

    package_text = args.package.read_text()
    pkg_names = harness.package_names(package_text, PKG_NAME, PKG_ENUMS)
    if re.search(r"\bRATIO_NOMINAL_SW\b", package_text):
        pkg_names += list(PKG_SPLIT)
    registers, fields = document_fields(args.interface.read_text())
    if not pkg_names or not fields:
        sys.exit("FAIL: found no package constants or no register fields")
    doc_expect = expectations(registers, fields)

    # Every macro of the header is compared with something
    defined = re.findall(r"^\s*#\s*define\s+(\w+)(\(?)", header.read_text(), re.M)
    checked = {PREFIX + n for n in pkg_names}
    checked |= {PREFIX + re.sub(r"\(\d+\)$", "", n) for n in doc_expect}
    stray = [name for name, _ in defined if name not in checked and name != GUARD]
    if stray:
        print("FAIL: header macros with no package constant or document entry: " + ", ".join(stray))
        return 1

    write_sources(out, header, pkg_names, doc_expect)

    binary = harness.build(out, header, args.package, "regs_header_check")
    check = harness.run([str(binary)])
    print(check.stdout.strip())
    return check.returncode


if __name__ == "__main__":
    sys.exit(main())
