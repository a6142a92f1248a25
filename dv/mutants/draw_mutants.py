#!/usr/bin/env python3
"""Draw the mutant lines of the RTL units and write or extend the mutant table."""
import argparse
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
DBA_TABLE = os.path.join(ROOT, "dv", "mutants", "dba_mutants.tsv")

# Units and their files, in the order of the table
UNITS = [
    ("engine", ["rtl/rbl_psm_engine.sv"]),
    ("wake_detect", ["rtl/rbl_psm_wake_detect.sv"]),
    ("sequencer", ["rtl/rbl_psm_sequencer.sv"]),
    ("negotiation", ["rtl/rbl_psm_negotiation.sv"]),
    ("timebase_core", ["rtl/rbl_psm_timebase_core.sv"]),
    ("timebase_main", ["rtl/rbl_psm_timebase_main.sv"]),
    ("timebase", ["rtl/rbl_psm_timebase.sv"]),
    ("estimator", ["rtl/rbl_psm_estimator.sv", "rtl/rbl_psm_serial_mult.sv",
                   "rtl/rbl_psm_serial_div.sv"]),
    ("grant_sched", ["rtl/rbl_psm_grant_sched.sv"]),
    ("regs", ["rtl/rbl_psm_regs.sv"]),
]

# Units of the allocation engine; its wrappers and package take no fault
DBA_UNITS = [
    ("frame", ["rtl/rbl_dba_frame.sv"]),
    ("tables", ["rtl/rbl_dba_tables.sv"]),
    ("report", ["rtl/rbl_dba_report.sv"]),
    ("pass", ["rtl/rbl_dba_pass.sv", "rtl/rbl_dba_pass_prep.sv", "rtl/rbl_dba_pass_sums.sv",
              "rtl/rbl_dba_pass_update.sv", "rtl/rbl_dba_pass_chain.sv", "rtl/rbl_dba_divider.sv"]),
    ("layout", ["rtl/rbl_dba_layout.sv", "rtl/rbl_dba_directed.sv"]),
    ("map_out", ["rtl/rbl_dba_map_out.sv"]),
    ("onu", ["rtl/rbl_dba_onu.sv"]),
    ("regs", ["rtl/rbl_dba_regs.sv"]),
]

# Each block has its own table, row ids (d1m01, a1m01) and random sources
BLOCKS = {
    "psm": {"units": UNITS, "table": TABLE, "id": "d", "source": "draw"},
    "dba": {"units": DBA_UNITS, "table": DBA_TABLE, "id": "a", "source": "dba.draw"},
}

CONTROL_COUNT = 15
DATA_COUNT = 15

HEADER_NOTE = ("# Deliberate test bugs for mutation testing. Each row is planted in a copy of "
               "rtl/ under build/mutants and never in the product.")
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old_text", "new_text",
           "build", "test", "seed", "result"]

DECLARATION_WORDS = {
    "logic", "wire", "reg", "bit", "int", "integer", "genvar", "parameter", "localparam",
    "typedef", "input", "output", "inout", "import", "export", "var", "byte", "shortint",
    "longint", "real", "string", "module", "endmodule", "package", "endpackage", "function",
    "endfunction", "task", "endtask", "interface", "endinterface", "struct", "enum",
}

# A name whose last word is one of these holds a condition, a state or a handshake
CONTROL_WORDS = {
    "state", "valid", "ready", "req", "ack", "en", "enable", "done", "busy", "fire",
    "ok", "hit", "pending", "accept", "issue", "wake", "abort", "load", "reload", "clear",
    "strobe", "flag", "sel", "allow", "allowed", "fail", "fault", "lock", "armed", "stall",
    "push", "pop", "full", "empty", "expire", "expired", "timeout", "traffic", "sync", "seen",
    "take", "hold", "sticky", "irq", "active", "up", "go", "off", "on", "open", "grant", "miss",
    "write", "read", "update", "apply", "commit", "step", "found", "settled", "blocked",
    "acked", "retry", "reverse", "mismatch", "outlier", "reinit", "capture", "supersede",
}


def control_name(name):
    words = [w for w in name.lower().split("_") if w]
    if words and words[0] in ("i", "o"):
        words = words[1:]
    while words and words[-1] in ("r", "nxt", "next", "q", "d", "s"):
        words = words[:-1]
    return bool(words) and words[-1] in CONTROL_WORDS


TOKEN = re.compile(
    r"\s+|\d*'[sS]?[bBoOdDhH][0-9a-fA-F_xXzZ?]+|'[01xXzZ]|\d+(\.\d+)?|[A-Za-z_$][\w$]*|"
    r"<<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|\+\+|--|\+=|-=|::|\+:|-:|->|.")


# ---------------------------------------------------------------------------
# Tokens

class Tok:
    def __init__(self, text, start, paren, bracket, brace):
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.paren = paren
        self.bracket = bracket
        self.brace = brace


def tokenize(code):
    """Split one line of code into tokens with their nesting depths."""
    tokens = []
    paren = bracket = brace = 0
    for match in TOKEN.finditer(code):
        text = match.group(0)
        if text.isspace():
            continue
        if text in (")",):
            paren -= 1
        elif text == "]":
            bracket -= 1
        elif text == "}":
            brace -= 1
        tokens.append(Tok(text, match.start(), paren, bracket, brace))
        if text == "(":
            paren += 1
        elif text == "[":
            bracket += 1
        elif text == "{":
            brace += 1
    protect_widths(tokens)
    return tokens


def protect_widths(tokens):
    """Mark cast widths and replication counts, which no operator touches."""
    for tok in tokens:
        tok.protected = False
    for index, tok in enumerate(tokens):
        following = tokens[index + 1].text if index + 1 < len(tokens) else ""
        if re.fullmatch(r"\d+", tok.text) and following in ("'", "{"):
            tok.protected = True
        if tok.text != "(":
            continue
        depth = 0
        for close in range(index, len(tokens)):
            depth += {"(": 1, ")": -1}.get(tokens[close].text, 0)
            if depth == 0:
                after = tokens[close + 1].text if close + 1 < len(tokens) else ""
                if after in ("'", "{"):
                    for inner in tokens[index:close + 1]:
                        inner.protected = True
                break


def is_operand_end(tok):
    """True where a token can end an operand, so a following + - & | is binary."""
    if tok is None:
        return False
    return tok.text in (")", "]", "}") or re.match(r"[\w$']", tok.text[-1]) is not None


def statement_head(tokens):
    """Index of the first token after a case label, an 'assign' or a one-line if."""
    index = 0
    # case label: NAME[, NAME]* :   or   default :
    probe = index
    while probe < len(tokens) and (re.match(r"[\w']", tokens[probe].text) or
                                   tokens[probe].text in (",", "::")):
        probe += 1
    if 0 < probe < len(tokens) and tokens[probe].text == ":" and not any(
            t.text in ("?",) for t in tokens[:probe]):
        index = probe + 1
    if index < len(tokens) and tokens[index].text == "assign":
        index += 1
    if index < len(tokens) and tokens[index].text == "else":
        index += 1
    if index < len(tokens) and tokens[index].text == "if":
        depth = 0
        for probe in range(index + 1, len(tokens)):
            if tokens[probe].text == "(":
                depth += 1
            elif tokens[probe].text == ")":
                depth -= 1
                if depth == 0:
                    index = probe + 1
                    break
    return index


def assignment_index(tokens):
    """Index of the assignment operator of a statement starting on this line, or None."""
    head = statement_head(tokens)
    if head >= len(tokens):
        return None
    depth = 0
    for index in range(head, len(tokens)):
        text = tokens[index].text
        if text in ("[", "{", "("):
            depth += 1
        elif text in ("]", "}", ")"):
            depth -= 1
        elif depth == 0 and text in ("=", "<="):
            return index
        elif depth == 0 and not (re.match(r"[\w$]", text) or text in (".", "::")):
            return None
    return None


# ---------------------------------------------------------------------------
# Operators, tried in this order; the first that applies to a line is its fault

def replace_token(code, tok, new):
    return code[:tok.start] + new + code[tok.end:]


def op_swap_token(old, new, binary_only=False, outside_brackets=False):
    def apply(code, tokens, assign):
        for index, tok in enumerate(tokens):
            if tok.text != old or index == assign or tok.protected:
                continue
            if outside_brackets and tok.bracket > 0:
                continue
            if binary_only and not is_operand_end(tokens[index - 1] if index else None):
                continue
            return replace_token(code, tok, new)
        return None
    return apply


def op_drop_not(code, tokens, assign):
    for tok in tokens:
        if tok.text == "!":
            return code[:tok.start] + code[tok.end:].lstrip()
    return None


def op_drop_invert(code, tokens, assign):
    for index, tok in enumerate(tokens):
        if tok.text == "~" and not is_operand_end(tokens[index - 1] if index else None):
            return code[:tok.start] + code[tok.end:].lstrip()
    return None


def op_invert_if(code, tokens, assign):
    for index, tok in enumerate(tokens):
        if tok.text == "if" and index + 1 < len(tokens) and tokens[index + 1].text == "(":
            opening = tokens[index + 1]
            for probe in range(index + 2, len(tokens)):
                if tokens[probe].text == ")" and tokens[probe].paren == opening.paren:
                    inner = code[opening.end:tokens[probe].start]
                    return code[:opening.end] + "!(" + inner + ")" + code[tokens[probe].start:]
            return None
    return None


def op_flip_bit(code, tokens, assign):
    for tok in tokens:
        if tok.text in ("1'b1", "1'b0"):
            return replace_token(code, tok, "1'b0" if tok.text == "1'b1" else "1'b1")
    return None


def op_swap_mux(code, tokens, assign):
    questions = [i for i, t in enumerate(tokens) if t.text == "?"]
    if len(questions) != 1:
        return None
    question = tokens[questions[0]]
    colons = [i for i, t in enumerate(tokens) if t.text == ":" and i > questions[0]
              and t.paren == question.paren and t.bracket == question.bracket
              and t.brace == question.brace]
    if len(colons) != 1:
        return None
    colon = tokens[colons[0]]
    # The false arm runs to the end of the enclosing group or the statement
    stop = None
    for tok in tokens[colons[0] + 1:]:
        if tok.paren < question.paren or tok.bracket < question.bracket or \
                tok.brace < question.brace or (tok.text in (";", ",") and
                                               tok.paren == question.paren and
                                               tok.brace == question.brace):
            stop = tok.start
            break
    if stop is None:
        return None
    true_arm = code[question.end:colon.start].strip()
    false_arm = code[colon.end:stop].strip()
    if not true_arm or not false_arm or true_arm == false_arm:
        return None
    return code[:question.end] + " " + false_arm + " : " + true_arm + code[stop:]


def op_off_by_one(code, tokens, assign):
    for index, tok in enumerate(tokens):
        if tok.bracket > 0 or tok.protected or (assign is not None and index < assign):
            continue
        match = re.fullmatch(r"(\d+)'([dD])(\d+)", tok.text)
        if match:
            return replace_token(code, tok, f"{match.group(1)}'d{int(match.group(3)) + 1}")
        if re.fullmatch(r"\d+", tok.text) and not (index + 1 < len(tokens) and
                                                   tokens[index + 1].text == "'"):
            return replace_token(code, tok, str(int(tok.text) + 1))
    return None


def op_fill_swap(code, tokens, assign):
    for tok in tokens:
        if tok.text in ("'0", "'1"):
            return replace_token(code, tok, "'1" if tok.text == "'0" else "'0")
    return None


ENUM_MEMBERS = {}
ENUM_TYPES = set()
ENUM_VARS = set()


def op_next_enum(code, tokens, assign):
    if assign is None:
        return None
    for tok in tokens[assign + 1:]:
        if tok.text in ENUM_MEMBERS:
            return replace_token(code, tok, ENUM_MEMBERS[tok.text])
    return None


def op_stuck_zero(code, tokens, assign):
    if assign is None or not tokens or tokens[-1].text != ";":
        return None
    target = [t.text for t in tokens[statement_head(tokens):assign] if re.match(r"[A-Za-z_]", t.text)]
    if target and target[0] in ENUM_VARS:
        return None
    rhs_start = tokens[assign].end
    rhs = code[rhs_start:tokens[-1].start].strip()
    if rhs in ("'0", "0", "1'b0"):
        return None
    return code[:rhs_start] + " '0" + code[tokens[-1].start:]


OPERATORS = [
    ("eq_to_ne", op_swap_token("==", "!=")),
    ("ne_to_eq", op_swap_token("!=", "==")),
    ("and_to_or", op_swap_token("&&", "||")),
    ("or_to_and", op_swap_token("||", "&&")),
    ("lt_to_le", op_swap_token("<", "<=", outside_brackets=True)),
    ("le_to_lt", op_swap_token("<=", "<", outside_brackets=True)),
    ("gt_to_ge", op_swap_token(">", ">=", outside_brackets=True)),
    ("ge_to_gt", op_swap_token(">=", ">", outside_brackets=True)),
    ("drop_not", op_drop_not),
    ("invert_if", op_invert_if),
    ("flip_bit", op_flip_bit),
    ("swap_mux", op_swap_mux),
    ("add_to_sub", op_swap_token("+", "-", binary_only=True, outside_brackets=True)),
    ("sub_to_add", op_swap_token("-", "+", binary_only=True, outside_brackets=True)),
    ("bitand_to_bitor", op_swap_token("&", "|", binary_only=True)),
    ("bitor_to_bitand", op_swap_token("|", "&", binary_only=True)),
    ("xor_to_or", op_swap_token("^", "|", binary_only=True)),
    ("drop_invert", op_drop_invert),
    ("shl_to_shr", op_swap_token("<<", ">>")),
    ("shr_to_shl", op_swap_token(">>", "<<")),
    ("off_by_one", op_off_by_one),
    ("fill_swap", op_fill_swap),
    ("next_enum", op_next_enum),
    ("stuck_zero", op_stuck_zero),
]


def first_fault(code):
    """The first operator in list order that changes this line, and the new line."""
    tokens = tokenize(code)
    assign = assignment_index(tokens)
    for name, apply in OPERATORS:
        new = apply(code, tokens, assign)
        if new is not None and new != code:
            return name, new
    return None, None


# ---------------------------------------------------------------------------
# Candidate lines

def strip_comments(lines):
    """Code of every line with comments blanked, same line count."""
    out = []
    in_block = False
    for line in lines:
        code = ""
        index = 0
        while index < len(line):
            if in_block:
                end = line.find("*/", index)
                if end < 0:
                    index = len(line)
                else:
                    in_block = False
                    index = end + 2
                continue
            if line.startswith("//", index):
                break
            if line.startswith("/*", index):
                in_block = True
                index += 2
                continue
            if line[index] == '"':
                end = line.find('"', index + 1)
                end = len(line) if end < 0 else end + 1
                code += line[index:end]
                index = end
                continue
            code += line[index]
            index += 1
        out.append(code.rstrip())
    return out


def module_names():
    names = set()
    for entry in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if entry.endswith(".sv"):
            with open(os.path.join(ROOT, "rtl", entry)) as handle:
                names.update(re.findall(r"^\s*module\s+(\w+)", handle.read(), re.M))
    return names


def type_names():
    """Typedef names and enum members of the package and the units."""
    names = set()
    for entry in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if not entry.endswith(".sv"):
            continue
        with open(os.path.join(ROOT, "rtl", entry)) as handle:
            text = "\n".join(strip_comments(handle.read().splitlines()))
        names.update(re.findall(r"}\s*(\w+)\s*;", text))
        names.update(re.findall(r"typedef\s+[^{;]*?(\w+)\s*;", text))
        ENUM_TYPES.update(re.findall(r"typedef\s+enum[^{]*{[^}]*}\s*(\w+)\s*;", text))
        for body in re.findall(r"typedef\s+enum[^{]*{([^}]*)}", text):
            members = re.findall(r"(\w+)\s*(?:=|,|$)", body.strip())
            members = [m for m in members if not re.fullmatch(r"\d+|[dDhHbB]\w*", m)]
            for index, member in enumerate(members):
                ENUM_MEMBERS[member] = members[(index + 1) % len(members)]
    # Variables and ports of an enum type, which a fill literal cannot be assigned to
    for entry in sorted(os.listdir(os.path.join(ROOT, "rtl"))):
        if entry.endswith(".sv"):
            with open(os.path.join(ROOT, "rtl", entry)) as handle:
                text = "\n".join(strip_comments(handle.read().splitlines()))
            for type_name, rest in re.findall(
                    r"(?:\w+::)?(\w+)\s+((?:[A-Za-z_]\w*\s*,\s*)*[A-Za-z_]\w*)\s*[;,)]", text):
                if type_name in ENUM_TYPES:
                    ENUM_VARS.update(name.strip() for name in rest.split(","))
    return names


def classify(code, statement):
    """control: conditions, state, enables and handshakes; data: values and arithmetic."""
    stripped = code.strip()
    if re.match(r"(end\s+)?(else\s+)?(if|case|unique\s+case|for|while)\b", stripped):
        return "control"
    if re.match(r"[\w,' ]+:\s*$", stripped):
        return "control"
    tokens = tokenize(statement)
    assign = assignment_index(tokens)
    head = statement_head(tokens)
    if assign is not None:
        lhs = " ".join(t.text for t in tokens[head:assign])
        rhs = tokens[assign + 1:]
    else:
        lhs = ""
        rhs = tokens
    names = re.findall(r"[A-Za-z_]\w*", re.sub(r"\[.*?\]", "", lhs))
    if names and not lhs.startswith("{") and control_name(names[0]):
        return "control"
    # The value of a mux comes from its arms, not from its select
    questions = [i for i, t in enumerate(rhs) if t.text == "?"]
    if questions:
        rhs = rhs[questions[0] + 1:]
    logical = {"==", "!=", "&&", "||", "!", "<", ">", ">=", "===", "!=="}
    for tok in rhs:
        if tok.text in logical or (tok.text == "<=" and assign is not None):
            return "control"
        if tok.text in ENUM_MEMBERS:
            return "control"
    rhs_text = " ".join(t.text for t in rhs).strip(" ;")
    if rhs_text in ("1'b0", "1'b1"):
        return "control"
    return "data"


def completes(stripped):
    """True where a line ends a statement or a statement header."""
    if stripped.endswith(";") or re.search(r"(\bbegin(\s*:\s*\w+)?|\bend|\belse|\bendcase|:)$",
                                           stripped):
        return True
    if re.match(r"(end\s+)?(else\s+)?((unique|priority)\s+)?(if|case|casez|for)\b", stripped):
        return stripped.count("(") == stripped.count(")") and stripped.endswith(")")
    return False


def candidates(path, modules, types):
    """(line number, class, operator, old text, new text) for every line that takes a fault."""
    with open(os.path.join(ROOT, path)) as handle:
        lines = handle.read().splitlines()
    codes = strip_comments(lines)
    found = []
    cond_stack = []  # True for an `ifndef SYNTHESIS region, whose assertions are skipped
    skip_until_semicolon = False
    header = False
    header_depth = 0
    header_opened = False
    instance_depth = None
    statement_start = None
    for number, code in enumerate(codes, start=1):
        stripped = code.strip()
        directive = re.match(r"`(ifndef|ifdef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            kind, name = directive.groups()
            if kind in ("ifdef", "ifndef"):
                cond_stack.append(kind == "ifndef" and name == "SYNTHESIS")
            elif kind == "endif" and cond_stack:
                cond_stack.pop()
            elif kind in ("else", "elsif") and cond_stack:
                cond_stack[-1] = False
            continue
        if any(cond_stack) or not stripped or stripped.startswith("`"):
            continue

        # Module header and port list
        if re.match(r"module\b", stripped):
            header, header_depth, header_opened = True, 0, False
        if header:
            header_depth += stripped.count("(") - stripped.count(")")
            header_opened = header_opened or "(" in stripped
            if header_depth == 0 and stripped.endswith(";") and (
                    header_opened or re.match(r"module\s+\w+\s*;", stripped)):
                header = False
            continue

        # Instances and their port connections
        first = re.match(r"[A-Za-z_]\w*", stripped)
        word = first.group(0) if first else ""
        if instance_depth is None and word in modules:
            instance_depth = 0
        if instance_depth is not None:
            instance_depth += stripped.count("(") - stripped.count(")")
            if instance_depth <= 0 and stripped.endswith(";"):
                instance_depth = None
            continue

        # Declarations, function headers and typedefs, to their semicolon
        if skip_until_semicolon:
            skip_until_semicolon = not stripped.endswith(";")
            continue
        if word in DECLARATION_WORDS or word in types or re.match(r"\w+::\w+\s+\w", stripped):
            skip_until_semicolon = not stripped.endswith(";")
            statement_start = None
            continue

        # Structure: blocks, loops, labels
        if re.match(r"(always_ff|always_comb|always_latch|always|initial|final|generate|"
                    r"endgenerate|for|foreach|while|repeat|forever)\b", stripped):
            statement_start = None
            continue
        if re.fullmatch(r"(end|begin|else|endcase|end\s+else|end\s+else\s+begin|"
                        r"begin\s*:\s*\w+|end\s*:\s*\w+|default\s*:\s*;?|\)\s*;?|"
                        r"[\w, ']+:)", stripped) or re.match(r"\w+\s*:\s*assert\b", stripped):
            statement_start = None
            continue

        # Statements, possibly over several lines; a continuation holds no assignment
        first_line = statement_start is None
        if first_line:
            statement_start = number
        statement = " ".join(codes[i - 1].strip() for i in range(statement_start, number + 1))
        if first_line:
            operator, new = first_fault(code)
        else:
            operator, new = continuation_fault(code)
        if completes(stripped):
            statement_start = None
        if operator is None:
            continue
        klass = classify(code, statement)
        old_text = lines[number - 1].strip()
        new_text = (new + lines[number - 1][len(code):]).strip()
        found.append((number, klass, operator, old_text, new_text))
    return found


def continuation_fault(code):
    """Faults on a continuation line, where no assignment operator can stand."""
    tokens = tokenize(code)
    for name, apply in OPERATORS:
        if name in ("next_enum", "stuck_zero"):
            continue
        new = apply(code, tokens, None)
        if new is not None and new != code:
            return name, new
    return None, None


# ---------------------------------------------------------------------------
# Draw

def shuf(items, count, source):
    """Pick count items with shuf from a fixed random source; the pick is repeatable."""
    if count <= 0 or not items:
        return []
    text = "".join(f"{index}\n" for index in range(len(items)))
    command = f"shuf -n {count} --random-source=<(yes {source})"
    result = subprocess.run(["bash", "-c", command], input=text, capture_output=True, text=True,
                            check=True)
    return [items[int(line)] for line in result.stdout.split()]


def read_table(path=TABLE):
    """Rows of the table, and its notes: the comment lines after the first."""
    rows = []
    notes = []
    with open(path) as handle:
        for number, line in enumerate(handle):
            line = line.rstrip("\n")
            if line.startswith("#"):
                if number > 0:
                    notes.append(line)
                continue
            fields = line.split("\t")
            if not line or fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                raise ValueError(f"{path} line {number + 1} has {len(fields)} fields, "
                                 f"not {len(COLUMNS)}")
            rows.append(dict(zip(COLUMNS, fields)))
    return rows, notes


def write_table(rows, notes, path=TABLE):
    with open(path, "w") as handle:
        handle.write(HEADER_NOTE + "\n")
        for note in notes:
            handle.write(note + "\n")
        handle.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            handle.write("\t".join(str(row[c]) for c in COLUMNS) + "\n")


def all_candidates(units=UNITS):
    modules = module_names()
    types = type_names()
    pool = {}
    for unit, files in units:
        for path in files:
            for number, klass, operator, old, new in candidates(path, modules, types):
                pool.setdefault((unit, klass), []).append({
                    "unit": unit, "file": path, "line": number, "class": klass,
                    "operator": operator, "old_text": old, "new_text": new})
    return pool


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", action="store_true", help="print the candidate lines and stop")
    parser.add_argument("--add", nargs=2, type=int, metavar=("CONTROL", "DATA"),
                        help="a later draw: add this many control and data rows")
    parser.add_argument("--units", default="", help="units of a later draw, all by default")
    parser.add_argument("--block", choices=sorted(BLOCKS), default="psm")
    parser.add_argument("--dry-run", action="store_true",
                        help="print the rows the draw gives instead of writing the table")
    args = parser.parse_args()

    block = BLOCKS[args.block]
    block_units = block["units"]
    table = block["table"]
    source = block["source"]
    pool = all_candidates(block_units)
    if args.list:
        for (unit, klass), items in sorted(pool.items()):
            for item in items:
                print(f"{unit}\t{klass}\t{item['file']}:{item['line']}\t{item['operator']}\t"
                      f"{item['old_text']}\t->\t{item['new_text']}")
        for unit, _ in block_units:
            print(f"# {unit}: {len(pool.get((unit, 'control'), []))} control, "
                  f"{len(pool.get((unit, 'data'), []))} data")
        return 0

    if args.add is None:
        if os.path.exists(table) and not args.dry_run:
            print("the table exists: the first draw is made once, later draws use --add")
            return 1
        picks = []
        # One control and one data line of every unit, then the rest from all units
        for unit, _ in block_units:
            for klass in ("control", "data"):
                picks += shuf(pool.get((unit, klass), []), 1, f"{source}1.{unit}.{klass}")
        for klass, total in (("control", CONTROL_COUNT), ("data", DATA_COUNT)):
            taken = sum(1 for p in picks if p["class"] == klass)
            rest = [item for unit, _ in block_units for item in pool.get((unit, klass), [])
                    if item not in picks]
            picks += shuf(rest, total - taken, f"{source}1.{klass}")
        rows = []
        notes = [f"# Draw 1: one line of each unit and class by shuf -n 1 "
                 f"--random-source=<(yes {source}1.UNIT.CLASS), then the rest of the "
                 f"{CONTROL_COUNT} control and {DATA_COUNT} data lines by shuf "
                 f"--random-source=<(yes {source}1.CLASS) over all units"]
        draw = 1
    else:
        rows, notes = read_table(table)
        draw = 1 + max(int(re.match(rf"{block['id']}(\d+)m", row["id"]).group(1))
                       for row in rows)
        units = args.units.split() or [unit for unit, _ in block_units]
        taken = {(row["file"], row["old_text"]) for row in rows}
        picks = []
        for klass, total in (("control", args.add[0]), ("data", args.add[1])):
            rest = [item for unit in units for item in pool.get((unit, klass), [])
                    if (item["file"], item["old_text"]) not in taken]
            picks += shuf(rest, total, f"{source}{draw}.{klass}")
        notes.append(f"# Draw {draw}: {args.add[0]} control and {args.add[1]} data lines of "
                     f"{' '.join(units)} by shuf --random-source=<(yes {source}{draw}.CLASS)")

    order = {unit: index for index, (unit, _) in enumerate(block_units)}
    picks.sort(key=lambda p: (order[p["unit"]], p["file"], p["line"]))
    for index, pick in enumerate(picks, start=1):
        pick.update(id=f"{block['id']}{draw}m{index:02d}", build="default", test="to choose",
                    seed="1", result="not run")
        rows.append(pick)
    if args.dry_run:
        for row in rows:
            print("\t".join(str(row[c]) for c in COLUMNS))
        return 0
    write_table(rows, notes, table)
    print(f"draw {draw}: {len(picks)} rows written to {os.path.relpath(table, ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
