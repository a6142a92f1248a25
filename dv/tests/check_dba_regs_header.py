#!/usr/bin/env python3
"""Check the allocation engine's C register header against its package and interface document."""

import argparse
import re
import sys
from pathlib import Path

import regs_header_check as harness
from regs_header_check import fail

ROOT = Path(__file__).resolve().parents[2]
PREFIX = "RBL_DBA_"
GUARD = "RBL_DBA_REGS_H"

# Package constants that the header carries under the same name
PKG_NAME = re.compile(r"^(ADDR_(?!W$)\w+|ID_VALUE|IRQ_\w+|NUM_IRQ|NUM_COUNTERS|RESET_\w+|GRANT_MAX)$")
PKG_ENUMS = ("counter_e", "table_e", "surplus_class_e")

# Header shifts and masks taken from package field positions and widths
PKG_FIELDS = {
    "CTRL_ENABLE_SHIFT": "CTRL_ENABLE",
    "CTRL_ENABLE_MASK": "1 << CTRL_ENABLE",
    "TBL_CMD_WRITE_SHIFT": "TBL_CMD_WRITE",
    "TBL_CMD_WRITE_MASK": "1 << TBL_CMD_WRITE",
    "TBL_CMD_TABLE_SHIFT": "TBL_CMD_TABLE_LSB",
    "TBL_CMD_TABLE_MASK": "((1 << $bits(table_e)) - 1) << TBL_CMD_TABLE_LSB",
    "TBL_CMD_ERROR_SHIFT": "TBL_CMD_ERROR",
    "TBL_CMD_ERROR_MASK": "1 << TBL_CMD_ERROR",
    "TBL_CMD_BUSY_SHIFT": "TBL_CMD_BUSY",
    "TBL_CMD_BUSY_MASK": "1 << TBL_CMD_BUSY",
    "STATUS_INIT_DONE_SHIFT": "STATUS_INIT_DONE",
    "STATUS_INIT_DONE_MASK": "1 << STATUS_INIT_DONE",
    "STATUS_BUILDING_SHIFT": "STATUS_BUILDING",
    "STATUS_BUILDING_MASK": "1 << STATUS_BUILDING",
    "STATUS_PUBLISHED_SHIFT": "STATUS_PUBLISHED",
    "STATUS_PUBLISHED_MASK": "1 << STATUS_PUBLISHED",
    "STATUS_SEQ_SHIFT": "STATUS_SEQ_LSB",
    "STATUS_SEQ_MASK": "((1 << SEQ_W) - 1) << STATUS_SEQ_LSB",
    "FRAME_WORDS_WORDS_MASK": "(1 << WORD_W) - 1",
    "DBRU_WORDS_WORDS_MASK": "(1 << DBRU_W) - 1",
    "PLOAMU_WORDS_WORDS_MASK": "(1 << PLOAMU_W) - 1",
    "OVERHEAD_WORDS_MASK": "(1 << OVERHEAD_W) - 1",
    "BUILD_LAST_CYCLES_MASK": "(1 << BUILD_CYC_W) - 1",
    "BUILD_WORST_CYCLES_MASK": "(1 << BUILD_CYC_W) - 1",
}

# Config entry fields: header name, field of config_t, data word
CONFIG_FIELDS = [
    ("CFG0_ALLOC_ID", "alloc_id", 0),
    ("CFG0_ONU", "onu", 0),
    ("CFG0_CLASS", "surplus_class", 0),
    ("CFG0_REPORTING", "reporting", 0),
    ("CFG0_ENABLE", "enable", 0),
    ("CFG1_FIXED_WORDS", "fixed_words", 1),
    ("CFG1_SERVICE_INTERVAL", "service_interval", 1),
    ("CFG1_DBRU_PERIOD", "dbru_period", 1),
    ("CFG1_WEIGHT", "weight", 1),
    ("CFG2_ASSURED_RATE", "assured_rate", 2),
    ("CFG2_MAX_RATE", "max_rate", 2),
    ("CFG3_ASSURED_BUCKET", "assured_bucket", 3),
    ("CFG3_MAX_BUCKET", "max_bucket", 3),
]

# Header fields of each register in the order the document's Fields column
# gives their bits
DOC_REGISTER_FIELDS = {
    "CTRL": ["CTRL_ENABLE"],
    "FRAME_WORDS": ["FRAME_WORDS_WORDS"],
    "DBRU_WORDS": ["DBRU_WORDS_WORDS"],
    "PLOAMU_WORDS": ["PLOAMU_WORDS_WORDS"],
    "OVERHEAD": ["OVERHEAD_WORDS"],
    "TBL_INDEX": ["TBL_INDEX_INDEX"],
    "TBL_CMD": ["TBL_CMD_WRITE", "TBL_CMD_TABLE", "TBL_CMD_BUSY", "TBL_CMD_ERROR"],
    "STATUS": ["STATUS_INIT_DONE", "STATUS_BUILDING", "STATUS_PUBLISHED", "STATUS_SEQ"],
    "BUILD_LAST": ["BUILD_LAST_CYCLES"],
    "BUILD_WORST": ["BUILD_WORST_CYCLES"],
}

# Header reset macro of each register whose document reset is not 0
DOC_RESETS = {
    "FRAME_WORDS": "RESET_FRAME_WORDS",
    "DBRU_WORDS": "RESET_DBRU_WORDS",
    "PLOAMU_WORDS": "RESET_PLOAMU_WORDS",
    "OVERHEAD": "RESET_OVERHEAD",
    "ID": "ID_VALUE",
}

# Counter and cause names of the document's counter table
DOC_COUNTERS = {
    "maps": "CNT_MAPS",
    "overruns": "CNT_OVERRUNS",
    "reports": "CNT_REPORTS",
    "stale": "CNT_STALE",
    "shortfall": "CNT_SHORTFALL",
    "record cuts": "CNT_RECORD_CUT",
    "order errors": "CNT_ORDER_ERROR",
    "skipped": "CNT_SKIPPED",
    "directed": "CNT_DIRECTED",
    "dropped": "CNT_DIRECTED_DROPPED",
}
DOC_CAUSES = {
    "map": "IRQ_MAP",
    "overrun": "IRQ_OVERRUN",
    "skipped": "IRQ_SKIPPED",
    "shortfall": "IRQ_SHORTFALL",
    "record cut": "IRQ_RECORD_CUT",
    "order error": "IRQ_ORDER_ERROR",
    "stale": "IRQ_STALE",
    "table error": "IRQ_TABLE_ERROR",
}

# Header config fields of each data word, in the document's order
DOC_CONFIG_WORDS = {
    0: ["CFG0_ALLOC_ID", "CFG0_ONU", "CFG0_CLASS", "CFG0_REPORTING", "CFG0_ENABLE"],
    1: ["CFG1_FIXED_WORDS", "CFG1_SERVICE_INTERVAL", "CFG1_DBRU_PERIOD", "CFG1_WEIGHT"],
    2: ["CFG2_ASSURED_RATE", "CFG2_MAX_RATE"],
    3: ["CFG3_ASSURED_BUCKET", "CFG3_MAX_BUCKET"],
}


def simple_tables(text):
    """Yield each reStructuredText simple table as rows of cells; a row whose
    first cell is empty continues the row before it."""
    lines = text.splitlines()
    rule = re.compile(r"=+( +=+)+")
    index = 0
    while index < len(lines):
        if not rule.fullmatch(lines[index].rstrip()):
            index += 1
            continue
        starts = [m.start() for m in re.finditer(r"=+", lines[index])]
        rules = 0
        rows = []
        index += 1
        while index < len(lines) and rules < 2:
            line = lines[index]
            if rule.fullmatch(line.rstrip()):
                rules += 1
            elif line.strip():
                cells = []
                for number, start in enumerate(starts):
                    stop = starts[number + 1] if number + 1 < len(starts) else len(line)
                    cells.append(line[start:stop].strip())
                if rows and not cells[0]:
                    rows[-1] = [f"{a} {b}".strip() for a, b in zip(rows[-1], cells)]
                else:
                    rows.append(cells)
            index += 1
        yield rows


def number(text):
    match = re.search(r"\b(0x[0-9A-Fa-f_]+|\d{1,3}(?:,\d{3})+|\d+)\b", text)
    if not match:
        return None
    token = match.group(1).replace(",", "").replace("_", "")
    return int(token, 16) if token.startswith("0x") else int(token)


def bit_specs(text):
    """Bit ranges of a Fields cell in order, parenthesized remarks dropped."""
    text = re.sub(r"\([^)]*\)", "", text)
    specs = []
    for item in re.split(r"[,;]", text):
        match = re.search(r"(?:\bbits? )?\b(\d+)(?::(\d+))?(?=\s+[A-Za-z`]|\s*$)", item)
        if match:
            high = int(match.group(1))
            low = int(match.group(2)) if match.group(2) else high
            specs.append((high, low))
    return specs


def field_macros(name, high, low):
    width = high - low + 1
    return {f"{name}_SHIFT": low, f"{name}_MASK": ((1 << width) - 1) << low}


def document_expectations(text):
    expect = {}
    seen = set()
    for rows in simple_tables(text):
        if not rows:
            continue
        head = rows[0]
        if head[:5] == ["Offset", "Name", "Type", "Reset", "Fields"]:
            for offset, name, _kind, reset, fields in (row[:5] for row in rows[1:]):
                name = name.replace("`", "")
                span = re.fullmatch(r"(0x[0-9A-Fa-f]+)-(0x[0-9A-Fa-f]+)", offset)
                if span:
                    base = name.rstrip("n")
                    first, last = int(span.group(1), 16), int(span.group(2), 16)
                    for index in range((last - first) // 4 + 1):
                        expect[f"ADDR_{base}{index}"] = first + 4 * index
                        expect[f"ADDR_{base}({index})"] = first + 4 * index
                    if base == "COUNTER":
                        expect["NUM_COUNTERS"] = (last - first) // 4 + 1
                else:
                    base = name
                    expect[f"ADDR_{base}"] = int(offset, 16)
                seen.add("registers")
                value = number(reset)
                if value is None:
                    fail(f"no reset value for {name} in the interface document")
                if base in DOC_RESETS:
                    expect[DOC_RESETS[base]] = value
                elif value != 0:
                    fail(f"no header reset macro known for {name}")
                if base in DOC_REGISTER_FIELDS:
                    specs = bit_specs(fields)
                    names = DOC_REGISTER_FIELDS[base]
                    if len(specs) != len(names):
                        fail(f"{name}: {len(specs)} fields in the document, {len(names)} expected")
                    for field, (high, low) in zip(names, specs):
                        expect.update(field_macros(field, high, low))
        elif head[:4] == ["Counter", "n", "Cause bit", "Event"]:
            for counter, index, cause, _event in (row[:4] for row in rows[1:]):
                if counter != "--":
                    expect[DOC_COUNTERS[counter]] = int(index)
                if cause != "--":
                    bit, _, label = cause.partition(" ")
                    expect[DOC_CAUSES[label]] = int(bit)
            seen.add("counters")
        elif head[:3] == ["Table", "Word", "Fields"]:
            for table, word, fields in (row[:3] for row in rows[1:]):
                if table != "config":
                    continue
                specs = bit_specs(fields)
                names = DOC_CONFIG_WORDS[int(word)]
                if len(specs) != len(names):
                    fail(f"config word {word}: {len(specs)} fields in the document, "
                         f"{len(names)} expected")
                for field, (high, low) in zip(names, specs):
                    expect.update(field_macros(field, high, low))
            seen.add("table words")
    missing = {"registers", "counters", "table words"} - seen
    if missing:
        fail("tables not found in the interface document: " + ", ".join(sorted(missing)))
    return expect


def header_macros(text):
    return re.findall(r"^\s*#\s*define\s+(\w+)(\(\w+\))?", text, re.M)


def write_sources(out, header, pkg_checks, doc_expect):
    (out / "dba_regs_header_check.c").write_text(harness.c_source(
        "check_dba_regs_header.py", header, PREFIX, [name for name, _ in pkg_checks], doc_expect))

    declarations = [
        "  import rbl_dba_pkg::*;",
        "  // Data word and lowest bit of a config field set to ones in an empty entry",
        "  function automatic longint unsigned word_of(input config_t entry, input int word);",
        "    return 64'((CONFIG_W'(entry) >> (32 * word)) & 32'hFFFF_FFFF);",
        "  endfunction",
        "",
        "  function automatic longint unsigned lowest(input longint unsigned mask);",
        "    for (int i = 0; i < 64; i++) if (mask[i]) return 64'(i);",
        "    return 64;",
        "  endfunction",
        "",
        "  config_t entry;",
    ]
    checks = []
    for name, expr in pkg_checks:
        if expr.startswith("config:"):
            _, field, word = expr.split(":")
            checks.append("    entry = '0;")
            checks.append(f"    entry.{field} = type(entry.{field})'('1);")
            value = f"word_of(entry, {word})"
            if name.endswith("_SHIFT"):
                value = f"lowest({value})"
            checks.append(f'    failures += hdr_check("{PREFIX}{name}", {value});')
        else:
            checks.append(f'    failures += hdr_check("{PREFIX}{name}", 64\'({expr}));')
    (out / "dba_regs_header_check.sv").write_text(harness.sv_source(
        "check_dba_regs_header.py", "dba_regs_header_check", checks, declarations))


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--header", type=Path, default=ROOT / "sw" / "rbl_dba_regs.h")
    parser.add_argument("--package", type=Path, default=ROOT / "rtl" / "rbl_dba_pkg.sv")
    parser.add_argument("--interface", type=Path, default=ROOT / "doc" / "dba_interface.rst")
    parser.add_argument("--out", type=Path, default=ROOT / "build" / "dba_regs_header")
    args = parser.parse_args()
    header = args.header.resolve()
    out = args.out.resolve()
    out.mkdir(parents=True, exist_ok=True)

    pkg_checks = [(name, name) for name in
                  harness.package_names(args.package.read_text(), PKG_NAME, PKG_ENUMS)]
    pkg_checks += list(PKG_FIELDS.items())
    for name, field, word in CONFIG_FIELDS:
        pkg_checks.append((f"{name}_SHIFT", f"config:{field}:{word}"))
        pkg_checks.append((f"{name}_MASK", f"config:{field}:{word}"))
    doc_expect = document_expectations(args.interface.read_text())
    if len(pkg_checks) < len(PKG_FIELDS) + 20 or not doc_expect:
        fail("found too few package constants or document values")

    # Numbered register names past the first are optional in the header, as the
    # array macro covers them
    defined = header_macros(header.read_text())
    plain = {name for name, args in defined if not args}
    doc_expect = {name: value for name, value in doc_expect.items()
                  if not re.fullmatch(r"ADDR_\w+?[1-9]\d*", name) or PREFIX + name in plain}

    # Every macro of the header is compared with something
    checked = {PREFIX + name for name, _ in pkg_checks}
    checked |= {PREFIX + name for name in doc_expect}
    stray = [name for name, args in defined
             if name != GUARD and (f"{name}(0)" if args else name) not in checked]
    if stray:
        fail("header macros with no package constant or document entry: " + ", ".join(stray))

    write_sources(out, header, pkg_checks, doc_expect)

    binary = harness.build(out, header, args.package, "dba_regs_header_check")
    check = harness.run([str(binary)], show_failure=False)
    print((check.stdout + check.stderr).strip())
    if check.returncode != 0 or "PASS:" not in check.stdout:
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
