#!/usr/bin/env python3
"""Draw one-line RTL mutants and run each against its test."""

import argparse
import concurrent.futures
import json
import os
import random
import re
import shlex
import shutil
import signal
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "tools"))
from run_tests import known_failures  # noqa: E402
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WORK = ROOT / "build" / "mutants"
SEED = 20261220

COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status"]
TABLE_NOTE = ("# Deliberate one-line RTL faults for mutation testing. Each is applied to a copy "
              "of rtl/ under build/mutants/, never to rtl/ itself.")

# Units and the files that make them up; lbs_top only connects them, and the primitives of
# rtl/common have their own tests
UNITS = ["pack", "voq", "sched_tbl", "slot_sel", "fab_tx", "fab_rx", "mid", "slot_timer",
         "reasm", "egress", "csr"]

OPERATORS = ["eq", "rel", "logic", "not", "bitwise", "arith", "ternary", "const", "offbyone",
             "index"]

# Words of a line that point to a test of the same topic
TOPICS = {
    "ecc": {"sec", "ded", "secded", "ecc", "syndrome", "single", "double"},
    "reset": {"reset"},
    "flush": {"flush", "timeout"},
    "conflict": {"conflict", "occupied", "overwrite"},
    "fenced": {"fence", "fenced"},
    "stale": {"stale", "window", "age"},
    "switch": {"switch", "epoch"},
    "classes": {"class", "classes", "strict", "quantum", "credit", "turn", "weighted", "cls"},
    "full": {"full", "thresh", "drop", "reserve"},
    "purge": {"purge", "purged"},
    "gaps": {"gap", "gaps", "lost"},
    "counters": {"counter", "counters", "count"},
    "registers": {"reg", "register", "paddr", "pwrite", "prdata"},
    "oversize": {"oversize", "max"},
    "ready": {"tready"},
}
BROAD = ("random", "all")

# A surviving row whose status starts with "equivalent" is proved equal to the RTL; one whose
# status starts with "waived" gives its reason after the word. The proofs run at N = 4 with
# and without the optional features, because the full-size builds are too large for them.
PROOF_CONFIGS = ("N4", "N4_MIN")
PROOFS = ROOT / "dv" / "mutants" / "proofs.tsv"
MAX_WAIVED = 2

# Wall-clock limit of one equivalence proof. A proof that reaches it fails.
PROOF_TIMEOUT = 1800

# Names of flags and flag vectors, for targets whose width alone does not tell
CONTROL_NAMES = re.compile(
    r"(^|_)(valid|ready|ok|en|enable|done|hit|fire|busy|empty|armed|stall|due|state)(_q)?$")


# Source text

def strip_comments(text):
    """Blank comments and strings, keeping every column in place."""
    out = []
    i = 0
    n = len(text)
    while i < n:
        if text.startswith("//", i):
            j = text.find("\n", i)
            j = n if j < 0 else j
            out.append(" " * (j - i))
            i = j
        elif text.startswith("/*", i):
            j = text.find("*/", i + 2)
            j = n if j < 0 else j + 2
            out.append(re.sub(r"[^\n]", " ", text[i:j]))
            i = j
        elif text[i] == '"':
            j = i + 1
            while j < n and text[j] != '"':
                j += 2 if text[j] == "\\" else 1
            j = min(j + 1, n)
            out.append('"' + " " * (j - i - 2) + '"')
            i = j
        else:
            out.append(text[i])
            i += 1
    return "".join(out).split("\n")


def depth_changes(text):
    """Net nesting change of (), [] and {} over a piece of text."""
    return sum(1 if c in "([{" else -1 if c in ")]}" else 0 for c in text)


def find_top_level(text, start, targets):
    """Position of the first of targets at nesting depth 0 from start, or -1."""
    depth = 0
    i = start
    while i < len(text):
        c = text[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
            if depth < 0:
                return -1
        elif depth == 0:
            for target in targets:
                if text.startswith(target, i):
                    return i
        i += 1
    return -1


def matching_paren(text, open_pos):
    depth = 0
    for i in range(open_pos, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


def assignment_operator(text, start):
    """Column and length of the assignment operator of a statement, or (-1, 0)."""
    depth = 0
    for i in range(start, len(text)):
        c = text[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif c == "=" and depth == 0:
            before = text[i - 1] if i > start else ""
            after = text[i + 1] if i + 1 < len(text) else ""
            if after == "=" or before in "=!":
                return -1, 0
            if before == "<":
                return i - 1, 2
            if before in "+-*|&^" and before:
                return i - 1, 2
            if before == ">":
                return -1, 0
            return i, 1
        elif c == ";" and depth == 0:
            break
    return -1, 0


# Declarations, for the width of an assignment's target

DECLARATION = re.compile(
    r"^\s*(?:(?:input|output|inout)\s+)?(?:(?:var|wire|reg)\s+)?"
    r"(?P<type>logic|bit|wire|reg|[A-Za-z_]\w*(?:::\w+)?)\s*(?:signed\s+|unsigned\s+)?"
    r"(?P<packed>(?:\[[^\]]*\]\s*)*)(?P<names>[A-Za-z_]\w*(?:\s*\[[^\]]*\])*"
    r"(?:\s*,\s*[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)*)\s*[;,)]?\s*$")
KEYWORDS = {"assign", "always_ff", "always_comb", "always_latch", "always", "if", "else",
            "end", "begin", "case", "for", "return", "module", "endmodule", "localparam",
            "parameter", "typedef", "function", "endfunction", "initial", "genvar",
            "import", "unique", "priority", "default", "int", "integer", "assert"}


def read_declarations(lines, enums):
    signals = {}
    for line in lines:
        match = DECLARATION.match(line)
        if not match or match.group("type") in KEYWORDS:
            continue
        kind = match.group("type")
        packed = len(re.findall(r"\[", match.group("packed")))
        for name_text in re.split(r"\s*,\s*", match.group("names")):
            name = re.match(r"\w+", name_text).group(0)
            if name in KEYWORDS:
                continue
            unpacked = name_text.count("[")
            if kind in ("logic", "bit", "wire", "reg"):
                signals[name] = ("bits", packed, unpacked)
            elif kind in enums or kind.endswith("_e"):
                signals[name] = ("enum", packed, unpacked)
            else:
                signals[name] = ("other", packed, unpacked)
    return signals


def read_types(paths):
    """Enum type names and one-bit struct fields of every source file."""
    enums = set()
    one_bit_fields = set()
    for path in paths:
        text = "\n".join(strip_comments(path.read_text()))
        for match in re.finditer(r"typedef\s+enum\b[^{]*\{[^}]*\}\s*(\w+)\s*;", text):
            enums.add(match.group(1))
        for match in re.finditer(r"typedef\s+struct\s+packed\s*\{([^}]*)\}", text):
            for field in re.finditer(r"(?:logic|bit)\s+(\w+)\s*;", match.group(1)):
                one_bit_fields.add(field.group(1))
    return enums, one_bit_fields


def target_is_control(target, signals, enums, one_bit_fields):
    target = target.strip()
    if ":" in re.sub(r"::", "", target):
        return False
    base = re.match(r"[A-Za-z_]\w*", target)
    if not base:
        return False
    fields = re.findall(r"\.(\w+)", target)
    if fields:
        name = fields[-1]
        return name in one_bit_fields or bool(CONTROL_NAMES.search(name))
    name = base.group(0)
    if CONTROL_NAMES.search(name):
        return True
    if name not in signals:
        return False
    kind, packed, unpacked = signals[name]
    if kind == "enum":
        return True
    if kind != "bits":
        return False
    selects = len(re.findall(r"\[", target))
    return packed - max(0, selects - unpacked) <= 0


def boolean_expression(text):
    text = text.strip().rstrip(";").strip()
    while text.startswith("(") and matching_paren(text, 0) == len(text) - 1:
        text = text[1:-1].strip()
    if re.match(r"!(?!=)", text):
        return True
    depth = 0
    for i, c in enumerate(text):
        depth += 1 if c in "([{" else -1 if c in ")]}" else 0
        if depth or c not in "&|=!<>":
            continue
        pair = text[i:i + 2]
        if pair in ("&&", "||", "==", "!=", "<=", ">="):
            return True
        if c in "<>" and text[i - 1:i] not in "<>" and text[i + 1:i + 2] not in "<>":
            return True
    return False


# Candidate lines

class Statement:
    def __init__(self, kind, target=""):
        self.kind = kind
        self.target = target
        self.rhs = ""
        self.lines = []


def skipped_lines(code):
    """Lines in `ifdef SYNTHESIS / `ifndef SYNTHESIS regions (either branch)."""
    skipped = [False] * len(code)
    stack = []
    for number, line in enumerate(code):
        words = line.split()
        word = words[0] if words else ""
        if word in ("`ifdef", "`ifndef"):
            stack.append(len(words) > 1 and words[1] == "SYNTHESIS")
            skipped[number] = True
        elif word in ("`else", "`elsif"):
            skipped[number] = True
        elif word == "`endif":
            skipped[number] = True
            if stack:
                stack.pop()
        elif any(stack) or word.startswith("`"):
            skipped[number] = True
    return skipped


def scan_statements(code):
    """Statements of one file with their physical lines and operator spans."""
    statements = []
    skipped = skipped_lines(code)
    typedef = False
    brace = 0
    proc = None
    begin_depth = 0
    reset_depth = None
    case_depths = []
    pending = None
    pending_depth = 0

    def begin_end(line):
        nonlocal begin_depth, reset_depth
        for word in re.findall(r"\b(begin|end|fork|join|join_any|join_none)\b", line):
            if word in ("begin", "fork"):
                begin_depth += 1
            else:
                begin_depth -= 1
                if reset_depth is not None and begin_depth <= reset_depth:
                    reset_depth = None

    def add_assignment(number, line, start, kind):
        nonlocal pending, pending_depth
        column, width = assignment_operator(line, start)
        if column < 0:
            return
        statement = Statement(kind, line[start:column].strip())
        rhs_start = column + width
        end = find_top_level(line, rhs_start, [";"])
        statement.rhs = line[rhs_start:end if end >= 0 else len(line)]
        statement.lines.append((number, [(rhs_start, end if end >= 0 else len(line))]))
        statements.append(statement)
        if end < 0:
            pending = statement
            pending_depth = depth_changes(line[rhs_start:])

    for number, line in enumerate(code):
        if skipped[number]:
            continue
        text = line.strip()
        if not text:
            continue

        # Continuation of a multi-line statement or condition
        if pending is not None:
            left = len(line) - len(line.lstrip())
            if pending.kind == "condition":
                close = -1
                depth = pending_depth
                for i in range(left, len(line)):
                    depth += 1 if line[i] == "(" else -1 if line[i] == ")" else 0
                    if depth == 0:
                        close = i
                        break
                pending.lines.append((number, [(left, close if close >= 0 else len(line))]))
                if close >= 0:
                    pending = None
                    begin_end(line[close:])
                    rest = re.sub(r"^\s*\)?\s*(begin\b(\s*:\s*\w+)?)?", "", line[close + 1:])
                    if rest.strip():
                        add_assignment(number, line, len(line) - len(rest), "statement")
                else:
                    pending_depth = depth
                continue
            end = -1
            depth = pending_depth
            for i in range(left, len(line)):
                c = line[i]
                depth += 1 if c in "([{" else -1 if c in ")]}" else 0
                if c == ";" and depth <= 0:
                    end = i
                    break
            pending.lines.append((number, [(left, end if end >= 0 else len(line))]))
            pending.rhs += " " + line[left:end if end >= 0 else len(line)]
            if end >= 0:
                pending = None
            else:
                pending_depth = depth
            continue

        # Type definitions
        if re.match(r"typedef\b", text):
            typedef = True
            brace = 0
        if typedef:
            brace += text.count("{") - text.count("}")
            if brace == 0 and text.endswith(";"):
                typedef = False
            continue

        # Module level: continuous assignments, and the start of procedural blocks
        if proc is None:
            if re.match(r"(always_ff|always_comb|always_latch|always)\b", text):
                proc = "always"
                begin_depth = 0
                case_depths = []
                reset_depth = None
                begin_end(line)
                if begin_depth == 0 and text.endswith(";"):
                    proc = None
                continue
            if re.match(r"(function|task)\b", text):
                proc = "function"
                begin_depth = 0
                case_depths = []
                reset_depth = None
                continue
            if re.match(r"(initial|final)\b", text):
                proc = "initial"
                begin_depth = 0
                begin_end(line)
                if begin_depth == 0:
                    proc = None
                continue
            if re.match(r"assign\b", text):
                add_assignment(number, line, line.index("assign") + len("assign"), "assign")
            continue

        # Procedural blocks
        if proc == "function" and re.match(r"end(function|task)\b", text):
            proc = None
            continue
        if proc == "initial":
            begin_end(line)
            if begin_depth == 0:
                proc = None
            continue

        start_depth = begin_depth
        position = len(line) - len(line.lstrip())
        prefix = re.match(r"((end|else|begin)\b(\s*:\s*\w+)?\s*)*", line[position:])
        position += prefix.end()
        rest = line[position:]
        begin_end(line[:position])

        in_reset = reset_depth is not None
        if re.match(r"endcase\b", rest):
            if case_depths:
                case_depths.pop()
        elif re.match(r"if\s*\(", rest):
            open_pos = line.index("(", position)
            close = matching_paren(line, open_pos)
            condition = line[open_pos + 1:close if close >= 0 else len(line)]
            if re.fullmatch(r"\s*!\s*\w*(rst|reset)\w*_n\s*", condition):
                reset_depth = begin_depth
                in_reset = True
            elif not in_reset:
                statement = Statement("condition")
                statement.lines.append((number, [(open_pos + 1,
                                                  close if close >= 0 else len(line))]))
                statement.rhs = condition
                statements.append(statement)
                if close < 0:
                    pending = statement
                    pending_depth = depth_changes(line[open_pos:])
                    continue
            if close >= 0:
                after = line[close + 1:]
                tail = re.sub(r"^\s*(begin\b(\s*:\s*\w+)?)?", "", after)
                begin_end(after)
                if tail.strip() and not in_reset:
                    add_assignment(number, line, len(line) - len(tail), "statement")
                if in_reset and "begin" not in after:
                    reset_depth = None
            continue
        elif re.match(r"((unique|priority)\s+)?case[zx]?\s*\(", rest):
            case_depths.append(begin_depth)
            open_pos = line.index("(", position)
            close = matching_paren(line, open_pos)
            if not in_reset and close >= 0:
                statement = Statement("condition")
                statement.lines.append((number, [(open_pos + 1, close)]))
                statement.rhs = line[open_pos + 1:close]
                statements.append(statement)
        elif re.match(r"(for|foreach|while|repeat|forever)\b", rest):
            pass
        elif re.match(r"(return)\b", rest):
            if not in_reset:
                start = position + len("return")
                end = find_top_level(line, start, [";"])
                statement = Statement("return")
                statement.lines.append((number, [(start, end if end >= 0 else len(line))]))
                statement.rhs = line[start:end]
                statements.append(statement)
        elif re.match(r"(\$|assert\b|assume\b|cover\b)", rest):
            pass
        elif case_depths and start_depth == case_depths[-1] and not re.match(r"begin\b", rest):
            colon = -1
            depth = 0
            for i in range(position, len(line)):
                c = line[i]
                depth += 1 if c in "([{" else -1 if c in ")]}" else 0
                if depth == 0 and (c in "?=" or line[i:i + 2] == "<="):
                    break
                if c == ":" and depth == 0 and line[i:i + 2] != "::" and line[i - 1] != ":":
                    colon = i
                    break
            if colon < 0 and not in_reset and assignment_operator(line, position)[0] >= 0:
                add_assignment(number, line, position, "statement")
            elif colon >= 0:
                after = line[colon + 1:]
                begin_end(after)
                tail = re.sub(r"^\s*(begin\b(\s*:\s*\w+)?)?", "", after)
                if tail.strip() and not in_reset and re.match(r"if\s*\(", tail.strip()) is None:
                    add_assignment(number, line, len(line) - len(tail), "statement")
            continue
        elif not in_reset and rest.strip():
            if not DECLARATION.match(line) or "=" in rest:
                add_assignment(number, line, position, "statement")
        begin_end(line[position:])
        if proc == "always" and begin_depth <= 0:
            proc = None
    return statements


# Operators

def excluded_columns(line):
    """Columns whose numbers set a width: casts, sizes, replications and part-selects."""
    excluded = set()
    for match in re.finditer(r"'\(", line):
        i = match.start() - 1
        if i >= 0 and line[i] == ")":
            depth = 0
            j = i
            while j >= 0:
                depth += 1 if line[j] == ")" else -1 if line[j] == "(" else 0
                if depth == 0:
                    break
                j -= 1
            excluded.update(range(max(j, 0), i + 1))
        else:
            j = i
            while j >= 0 and (line[j].isalnum() or line[j] == "_"):
                j -= 1
            excluded.update(range(j + 1, i + 1))
    for match in re.finditer(r"\d+\s*\{", line):
        excluded.update(range(match.start(), match.end()))
    for match in re.finditer(r"\[[^\[\]]*:[^\[\]]*\]", line):
        excluded.update(range(match.start(), match.end()))
    return excluded


def operand_before(line, i):
    j = i - 1
    while j >= 0 and line[j] == " ":
        j -= 1
    return j >= 0 and (line[j].isalnum() or line[j] in "_)]'")


def find_mutations(line, spans):
    """Every (operator, start, end, replacement) that applies inside the spans."""
    found = []
    excluded = excluded_columns(line)
    literal = re.compile(r"(?<![\w'$])(\d+)?'([sS]?)([bBdDhHoO])([0-9a-fA-F_]+)\b|"
                         r"(?<![\w)\]])'([01])(?![\w'])|(?<![\w'$.])(\d+)(?![\w'.{])")

    for first, last in spans:
        segment_end = min(last, len(line))
        i = first
        while i < segment_end:
            two = line[i:i + 2]
            three = line[i:i + 3]
            c = line[i]
            prev = line[i - 1] if i > 0 else ""
            if three in ("===", "!==", "|->", "|=>", "<<<", ">>>"):
                i += 3
                continue
            if two in ("==", "!="):
                found.append(("eq", i, i + 2, "!=" if two == "==" else "=="))
                i += 2
                continue
            if two in ("&&", "||"):
                found.append(("logic", i, i + 2, "||" if two == "&&" else "&&"))
                i += 2
                continue
            if two in ("<<", ">>", "->", "=>", "::", "+:", "-:", "++", "--"):
                i += 2
                continue
            if two in ("<=", ">="):
                found.append(("rel", i, i + 2, ">" if two == "<=" else "<"))
                i += 2
                continue
            if c in "<>" and operand_before(line, i):
                found.append(("rel", i, i + 1, ">=" if c == "<" else "<="))
            elif c == "!" and line[i + 1:i + 2] != "=":
                found.append(("not", i, i + 1, ""))
            elif c in "&|" and operand_before(line, i) and line[i + 1:i + 2] != "=":
                found.append(("bitwise", i, i + 1, "|" if c == "&" else "&"))
            elif c in "+-" and operand_before(line, i) and i not in excluded \
                    and line[i + 1:i + 2] not in ("=", ">", ":"):
                found.append(("arith", i, i + 1, "-" if c == "+" else "+"))
            elif c == "?":
                start = condition_start(line, i, first)
                condition = line[start:i].rstrip()
                if condition:
                    found.append(("ternary", start, start + len(condition),
                                  f"!({condition.strip()})"))
            elif c == "[" and i not in excluded:
                match = re.match(r"\[\s*(\d+)\s*\]", line[i:])
                before = line[:i].rstrip()[-1:]
                if match and before and (before.isalnum() or before in "_])"):
                    value = int(match.group(1))
                    other = value + 1 if value % 2 == 0 else value - 1
                    found.append(("index", i, i + match.end(), f"[{other}]"))
            i += 1

        for match in literal.finditer(line, first, segment_end):
            if match.start() in excluded or line[match.start() - 1:match.start()] == "[" and \
                    re.match(r"\d+\s*\]", line[match.start():]):
                continue
            if match.group(4) is not None:
                size = match.group(1)
                base = match.group(3).lower()
                digits = match.group(4).replace("_", "")
                radix = {"b": 2, "d": 10, "h": 16, "o": 8}[base]
                if not re.fullmatch(r"[0-9a-fA-F]+", digits):
                    continue
                try:
                    value = int(digits, radix)
                except ValueError:
                    continue
                bits = int(size) if size else 32
                if bits == 1:
                    found.append(("const", match.start(), match.end(), f"1'{base}{1 - value}"))
                    continue
                other = value + 1 if value + 1 < (1 << bits) else value - 1
                text = {2: format(other, "b"), 10: str(other), 16: format(other, "x"),
                        8: format(other, "o")}[radix]
                prefix = f"{size}'{match.group(2)}{match.group(3)}"
                found.append(("offbyone", match.start(), match.end(), prefix + text))
            elif match.group(5) is not None:
                found.append(("const", match.start(), match.end(),
                              "'1" if match.group(5) == "0" else "'0"))
            elif match.group(6) is not None:
                value = int(match.group(6))
                found.append(("offbyone", match.start(), match.end(), str(value + 1)))
    return found


def condition_start(line, question, first):
    """Column where the condition of the ?: at column question begins."""
    depth = 0
    i = question - 1
    while i >= first:
        c = line[i]
        if c in ")]}":
            depth += 1
        elif c in "([{":
            if depth == 0:
                break
            depth -= 1
        elif depth == 0 and c in ",?:" and line[i - 1:i + 1] != "::" \
                and line[i:i + 2] != "::":
            break
        elif depth == 0 and c == "=" and line[i - 1:i] not in ("=", "!", "<", ">") \
                and line[i + 1:i + 2] != "=":
            break
        i -= 1
    start = i + 1
    while start < question and line[start] == " ":
        start += 1
    return start


def apply_mutation(line, mutation):
    _, start, end, replacement = mutation
    return line[:start] + replacement + line[end:]


# Candidates of the whole RTL

def unit_of(path):
    stem = path.stem
    if not stem.startswith("lbs_"):
        return None
    rest = stem[len("lbs_"):]
    for unit in sorted(UNITS, key=len, reverse=True):
        if rest == unit or rest.startswith(unit + "_"):
            return unit
    return None


def rtl_files():
    files = []
    for path in sorted((ROOT / "rtl").glob("*.sv")):
        if path.stem.endswith("_pkg") or unit_of(path) is None:
            continue
        files.append(path)
    return files


def candidates():
    enums, one_bit_fields = read_types(sorted((ROOT / "rtl").rglob("*.sv")))
    result = []
    for path in rtl_files():
        source = path.read_text().split("\n")
        code = strip_comments(path.read_text())
        signals = read_declarations(code, enums)
        spans_of = {}
        control_of = {}
        for statement in scan_statements(code):
            if statement.kind == "condition":
                control = True
            elif statement.kind == "return":
                control = boolean_expression(statement.rhs)
            else:
                control = target_is_control(statement.target, signals, enums, one_bit_fields) \
                    or boolean_expression(statement.rhs)
            for number, spans in statement.lines:
                spans_of.setdefault(number, []).extend(spans)
                control_of[number] = control_of.get(number, False) or control
        for number in sorted(spans_of):
            mutations = find_mutations(code[number], spans_of[number])
            if not mutations:
                continue
            control = control_of[number] or "?" in code[number]
            result.append({
                "unit": unit_of(path),
                "file": path.relative_to(ROOT).as_posix(),
                "line": number + 1,
                "class": "control" if control else "data",
                "old": source[number],
                "mutations": mutations,
            })
    return result


def pick_mutation(candidate, seed):
    chooser = random.Random(f"{seed}:{candidate['file']}:{candidate['line']}")
    operators = [op for op in OPERATORS if any(m[0] == op for m in candidate["mutations"])]
    operator = chooser.choice(operators)
    mutation = chooser.choice([m for m in candidate["mutations"] if m[0] == operator])
    old = candidate["old"]
    return operator, apply_mutation(old, mutation)


# Shuffling, always through shuf with a fixed random source

def shuffled(items, source):
    if not items:
        return []
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def random_source(seed):
    WORK.mkdir(parents=True, exist_ok=True)
    path = WORK / f"seed-{seed}.bin"
    line = f"{seed}\n".encode()
    path.write_bytes(line * ((1 << 20) // len(line) + 1))
    return path


# Tests

def parse_tests():
    tests = []
    for path in sorted(ROOT.glob("dv/**/*.tests")):
        for raw in path.read_text().splitlines():
            words = raw.split("#", 1)[0].split()
            if len(words) >= 3:
                tests.append({"name": words[0], "top": words[1],
                              "list": path.parent / f"{words[1]}.f",
                              "unit_level": path.parent.name == "unit"})
    return tests


def filelist_paths(flist, seen=None):
    seen = set() if seen is None else seen
    if flist in seen or not flist.is_file():
        return set()
    seen.add(flist)
    paths = set()
    text = re.sub(r"//[^\n]*|#[^\n]*", "", flist.read_text())
    tokens = iter(shlex.split(text))
    for token in tokens:
        if token in ("-f", "-F"):
            target = next(tokens)
            base = ROOT if token == "-f" else flist.parent
            paths |= filelist_paths((base / target).resolve(), seen)
        elif token in ("-I", "-y", "-v", "-incdir"):
            next(tokens)
        elif not token.startswith(("-", "+")):
            paths.add((ROOT / token).resolve())
    return paths


def words_of(text):
    return {w for w in re.split(r"[^a-z0-9]+", text.lower().replace("_", " ")) if w}


def choose_test(row, tests, lists):
    path = (ROOT / row["file"]).resolve()
    main = (ROOT / "rtl" / f"lbs_{row['unit']}.sv").resolve()
    own = [t for t in tests if t["unit_level"] and path in lists[t["list"]]
           and main in lists[t["list"]]]
    pool = own or [t for t in tests if t["unit_level"] and path in lists[t["list"]]] \
        or [t for t in tests if path in lists[t["list"]]]
    if not pool:
        return ""
    # The line and its neighbours name the topic
    source = (ROOT / row["file"]).read_text().split("\n")
    number = int(row["line"]) - 1
    line_words = words_of(" ".join(source[max(0, number - 3):number + 4]))
    best = None
    for order, test in enumerate(pool):
        name_words = words_of(test["name"])
        score = sum(1 for topic, keys in TOPICS.items()
                    if (topic in name_words or keys & name_words) and keys & line_words)
        broad = any(word in name_words for word in BROAD)
        rank = (-score, not broad, order)
        if best is None or rank < best[0]:
            best = (rank, test["name"])
    return best[1]


# Table

def read_table(path):
    rows = []
    header = None
    for raw in path.read_text().splitlines():
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if header is None:
            header = fields
            continue
        fields += [""] * (len(header) - len(fields))
        rows.append(dict(zip(header, fields)))
    return rows


def write_table(path, rows):
    path.parent.mkdir(parents=True, exist_ok=True)
    lines = [TABLE_NOTE, "\t".join(COLUMNS)]
    for row in rows:
        lines.append("\t".join(str(row.get(column, "")) for column in COLUMNS))
    path.write_text("\n".join(lines) + "\n")


def draw(args):
    out = Path(args.out)
    existing = read_table(out) if out.exists() else []
    if existing and not args.add:
        print(f"{out} exists; a later draw only adds rows (--add)")
        return 1
    taken = {(row["file"], row["old"].strip()) for row in existing}

    source = random_source(args.seed)
    pool = [c for c in candidates() if (c["file"], c["old"].strip()) not in taken]
    keys = {f"{c['file']}:{c['line']}": c for c in pool}
    order = [keys[key] for key in shuffled(sorted(keys), source)]
    units = [u for u in shuffled(sorted(UNITS), source) if any(c["unit"] == u for c in pool)]
    if args.list:
        for c in pool:
            operators = sorted({m[0] for m in c["mutations"]})
            print(f"{c['unit']}\t{c['file']}:{c['line']}\t{c['class']}\t{','.join(operators)}"
                  f"\t{c['old'].strip()}")
        return 0

    # Round robin over the shuffled units, control lines first, then data lines from where
    # the control round stopped
    picked = []
    turn = 0
    for line_class, count in (("control", args.control), ("data", args.data)):
        queues = {u: [c for c in order if c["unit"] == u and c["class"] == line_class]
                  for u in units}
        taken_here = 0
        idle = 0
        while taken_here < count and idle < len(units):
            unit = units[turn % len(units)]
            turn += 1
            if queues[unit]:
                picked.append(queues[unit].pop(0))
                taken_here += 1
                idle = 0
            else:
                idle += 1
        if taken_here < count:
            print(f"only {taken_here} {line_class} lines could be drawn")
            return 1

    tests = parse_tests()
    lists = {t["list"]: filelist_paths(t["list"].resolve()) for t in tests}
    number = max([int(row["id"][1:]) for row in existing] or [0])
    rows = list(existing)
    for candidate in picked:
        number += 1
        operator, new = pick_mutation(candidate, args.seed)
        row = {"id": f"m{number:02d}", "unit": candidate["unit"], "file": candidate["file"],
               "line": candidate["line"], "class": candidate["class"], "operator": operator,
               "old": candidate["old"].strip(), "new": new.strip(), "status": ""}
        row["test"] = choose_test(row, tests, lists)
        rows.append(row)
    write_table(out, rows)
    print(f"{len(picked)} rows drawn into {out} (seed {args.seed}, {len(pool)} candidate lines)")
    return 0


# Running

def locate(lines, row):
    """Index of the row's line in the file: its own number if the text is there, else the
    nearest line with the same text."""
    old = row["old"].strip()
    number = int(row["line"]) - 1
    if 0 <= number < len(lines) and lines[number].strip() == old:
        return number
    hits = [i for i, line in enumerate(lines) if line.strip() == old]
    if not hits:
        return None
    return min(hits, key=lambda i: abs(i - number))


def prepare(row, folder):
    if folder.exists():
        shutil.rmtree(folder)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    path = folder / row["file"]
    lines = path.read_text().split("\n")
    number = locate(lines, row)
    if number is None:
        return None, "line gone"
    indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
    lines[number] = indent + row["new"].strip()
    path.write_text("\n".join(lines))
    note = "" if number == int(row["line"]) - 1 else f"found at line {number + 1}"
    return number, note


def run_test(runner, test, work, rtl_root=None):
    # The top-level testbenches find their input files from the repository root, which is
    # further up from a mutant's build folder than from the usual one
    command = shlex.split(runner) + ["-k", f"^{re.escape(test)}$", "--work-root", str(work),
                                     "--sim-args", f"+cases={ROOT / 'dv' / 'tests' / 'cases'}"]
    if rtl_root is not None:
        command += ["--rtl-root", str(rtl_root)]
    result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    output = result.stdout + result.stderr
    (work).mkdir(parents=True, exist_ok=True)
    (work / "runner.log").write_text(output)
    for line in output.splitlines():
        if line.startswith("PASS  ") and line.split()[1] == test:
            return "pass", ""
        if line.startswith("FAIL  ") and line.split()[1] == test:
            reason = re.sub(r"^FAIL\s+\S+\s+[\d.]+ s\s+", "", line)
            if reason.startswith("build error"):
                return "build", reason
            if reason.startswith("time-out"):
                return "timeout", reason
            return "fail", reason
    if re.search(r"^0 passed, 0 failed", output, re.M):
        return "missing", "no such test"
    return "missing", output.strip().splitlines()[-1] if output.strip() else "no output"


def run(args):
    table = Path(args.table)
    if not table.is_file():
        print(f"FAIL  mutant table {table} is missing")
        print("0 passed, 1 failed")
        return 1
    rows = read_table(table)
    units = set()
    for word in (args.units or "").replace(",", " ").split():
        units.add(word[len("lbs_"):] if word.startswith("lbs_") else word)
    unknown = units - set(UNITS)
    if unknown:
        print(f"FAIL  unknown units: {' '.join(sorted(unknown))}")
        print("0 passed, 1 failed")
        return 1
    selected = [r for r in rows if (not units or r["unit"] in units)
                and (not args.ids or r["id"] in args.ids.replace(",", " ").split())]
    if not selected:
        print("FAIL  no mutant selected")
        print("0 passed, 1 failed")
        return 1
    work = Path(args.work)

    # A waiver needs its reason, and the whole table holds at most MAX_WAIVED of them
    waived = [r for r in rows if r["status"].lower().startswith("waived")]
    bad = [r["id"] for r in waived if len(r["status"].split(None, 1)) < 2]
    if bad or len(waived) > MAX_WAIVED:
        problem = (f"waivers without a reason: {' '.join(bad)}" if bad else
                   f"{len(waived)} rows waived, at most {MAX_WAIVED} may be")
        print(f"FAIL  mutant table {table}: {problem}")
        print("0 passed, 1 failed")
        return 1

    # The named tests must pass on the unmodified RTL, or a failure proves nothing
    baseline = {}
    names = sorted({r["test"] for r in selected if r["test"]})
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_test, args.runner, name, work / "baseline"): name
                   for name in names}
        for future in concurrent.futures.as_completed(futures):
            baseline[futures[future]] = future.result()

    def one(row):
        if not row["test"]:
            return "NO-TEST", "no test compiles this file"
        if row["new"].strip() == row["old"].strip():
            return "NO-CHANGE", "new text equals old text"
        state, reason = baseline.get(row["test"], ("missing", ""))
        if state == "missing":
            return "NO-TEST", f"{row['test']}: {reason}"
        if state != "pass":
            return "NO-BASELINE", f"{row['test']} fails without the mutant: {reason}"
        folder = work / row["id"]
        number, note = prepare(row, folder)
        if number is None:
            return "LINE-GONE", f"{row['file']}: line '{row['old']}' not found"
        state, reason = run_test(args.runner, row["test"], folder / "sim", folder / "rtl")
        verdict = {"pass": "SURVIVED", "fail": "KILLED", "build": "BUILD-ERROR",
                   "timeout": "TIMEOUT", "missing": "NO-TEST"}[state]
        if verdict == "SURVIVED" and args.search:
            killers = []
            for other in args.search_tests(row):
                if other == row["test"]:
                    continue
                state, _ = run_test(args.runner, other, folder / "search", folder / "rtl")
                if state == "fail":
                    killers.append(other)
            others = [t for t in args.search_tests(row) if t != row["test"]]
            reason = (f"{len(others)} more tests of the file run; " +
                      ("killed by " + ", ".join(killers) if killers else "none kills it"))
        status = row["status"].split()[0].rstrip(":").lower() if row["status"].strip() else ""
        if verdict == "SURVIVED" and status == "equivalent":
            scope = proof_scope(row)
            failed = [c for c in scope["configs"]
                      if not prove(row, c, folder, 2, args.proof_timeout)]
            if failed:
                reason = f"no proof of equivalence for {', '.join(failed)} ({folder / 'eqy'})"
            else:
                verdict, reason = "EQUIVALENT", (f"proved at {scope['top']} for "
                                                 f"{', '.join(scope['configs'])}")
        elif verdict == "SURVIVED" and status == "waived":
            verdict, reason = "WAIVED", row["status"].split(None, 1)[-1]
        return verdict, "; ".join(x for x in (note, reason) if x)

    if args.search:
        tests = parse_tests()
        lists = {t["list"]: filelist_paths(t["list"].resolve()) for t in tests}

        def search_tests(row):
            path = (ROOT / row["file"]).resolve()
            return [t["name"] for t in tests if t["unit_level"] and path in lists[t["list"]]]
        args.search_tests = search_tests

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(one, row): row for row in selected}
        for future in concurrent.futures.as_completed(futures):
            row = futures[future]
            verdict, reason = future.result()
            results[row["id"]] = (verdict, reason)
            print(f"{verdict:<11}  {row['id']}  {row['unit']:<10}  {row['test']:<22}  {reason}",
                  flush=True)

    # A row listed as failing in the known-issues list, as mutants.<id>, is reported and not
    # counted, like a known failing test
    known = known_failures()
    good = ("KILLED", "EQUIVALENT", "WAIVED")
    listed = {i for i, (v, _) in results.items() if v not in good and f"mutants.{i}" in known}
    for row_id in sorted(listed):
        print(f"KNOWN        {row_id}  (known issue: {known[f'mutants.{row_id}']})", flush=True)
    passed = sum(1 for v, _ in results.values() if v in good)
    failed = len(results) - passed - len(listed)
    counts = {}
    for verdict, _ in results.values():
        counts[verdict] = counts.get(verdict, 0) + 1
    print("")
    for row in selected:
        verdict = results[row["id"]][0]
        print(f"{row['id']}  {verdict:<11}  {row['file']}:{row['line']}  {row['old']}  ->  "
              f"{row['new']}")
    print("")
    print("  ".join(f"{k} {v}" for k, v in sorted(counts.items())))
    if args.record:
        for row in rows:
            if row["id"] in results and results[row["id"]][0] not in ("EQUIVALENT", "WAIVED"):
                row["status"] = results[row["id"]][0]
        write_table(table, rows)
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


# Equivalence proofs

def rtl_sources(root):
    """Every RTL file of the design, in compile order, under root."""
    sources = []
    for name in ("lbs_common.f", "lbs.f"):
        for token in (ROOT / "rtl" / name).read_text().split():
            if token.startswith("rtl/") and token.endswith(".sv"):
                sources.append(str(root / token))
    return sources


def state_and_ports(script, work):
    """Names of the ports and register outputs of the design that script reads."""
    netlist = work / "gold.json"
    try:
        result = subprocess.run(["yosys", "-q", "-p", f"{script}; write_json {netlist}"],
                                cwd=work, capture_output=True, text=True,
                                env={**os.environ, "TMPDIR": "/tmp"})
    except OSError as error:
        (work / "gold.log").write_text(f"{error}\n")
        return None
    if result.returncode != 0:
        (work / "gold.log").write_text(result.stdout + result.stderr)
        return None
    modules = json.loads(netlist.read_text())["modules"].values()
    module = next(m for m in modules if int(m.get("attributes", {}).get("top", "0"), 2))
    names = set(module["ports"])
    state_bits = set()
    for cell in module["cells"].values():
        if re.search(r"dff|ff$|latch", cell["type"]):
            state_bits.update(b for b in cell["connections"]["Q"] if isinstance(b, int))
    for name, net in module["netnames"].items():
        if not net.get("hide_name") and state_bits.intersection(net["bits"]):
            names.add(name)
    return sorted(names)


def proof_scope(row):
    """Top module, configurations, extra source files and cut modules of a row's proof: the
    unit's top at every proof configuration unless proofs.tsv names a smaller module."""
    scope = {"top": f"lbs_{row['unit']}", "configs": list(PROOF_CONFIGS), "sources": [],
             "cut": []}
    for entry in read_table(PROOFS) if PROOFS.is_file() else []:
        if entry["id"] == row["id"]:
            scope["top"] = entry["top"]
            scope["configs"] = entry["configs"].split()
            scope["sources"] = [str(ROOT / s) for s in entry["sources"].split() if s != "-"]
            scope["cut"] = [m for m in entry.get("cut", "").split() if m != "-"]
    return scope


def cut_commands(modules):
    """Script lines that take the instances of each module out of a flattened design. The nets
    they drive become inputs, which the two designs share by name, and the nets they read become
    outputs, which must match. This holds only for a module that is the same on both sides."""
    lines = []
    for module in modules:
        lines += [f"expose -input t:{module} %co1 w:* %i", f"expose t:{module} %ci1 w:* %i",
                  f"delete t:{module}"]
    return "".join(f"{line}\n" for line in lines)


def kill_tree(pid):
    """End a process and all its descendants. SymbiYosys starts its solvers in process groups of
    their own, so ending the group of eqy alone leaves them running."""
    children = {}
    for stat in Path("/proc").glob("[0-9]*/stat"):
        try:
            fields = stat.read_text().rsplit(")", 1)[1].split()
        except OSError:
            continue
        children.setdefault(int(fields[1]), []).append(int(stat.parent.name))
    doomed, todo = [], [pid]
    while todo:
        current = todo.pop()
        doomed.append(current)
        todo += children.get(current, [])
    for victim in doomed:
        try:
            os.kill(victim, signal.SIGKILL)
        except OSError:
            pass


def prove(row, config, folder, jobs, timeout=PROOF_TIMEOUT):
    """Prove the mutant equal to the RTL at the ports of its proof's top module with eqy, in
    one configuration.

    Only ports and registers are matched, so a changed value that no register or port ever
    takes in does not count as a difference.
    """
    scope = proof_scope(row)
    top = scope["top"]
    models = " ".join(str(p) for p in sorted((ROOT / "dv" / "models").glob("*.sv")))
    models = " ".join([models] + scope["sources"])
    work = folder / "eqy"
    work.mkdir(parents=True, exist_ok=True)
    mutated = (folder / row["file"]).read_text()
    changed = [m for m in scope["cut"] if re.search(rf"^\s*module\s+{m}\b", mutated, re.M)]
    if changed:
        message = f"the mutated file defines {' '.join(changed)}, which the proof cuts out\n"
        (work / f"{config.lower()}.log").write_text(message)
        return False
    boxes = "".join(f"--blackboxed-module {m} " for m in scope["cut"])
    cuts = cut_commands(scope["cut"])
    purge = f"hierarchy -top {top} -purge_lib\n" if scope["cut"] else ""
    scripts = {}
    for side, root in (("gold", ROOT), ("gate", folder)):
        scripts[side] = (f"read_slang -D SYNTHESIS {boxes}{' '.join(rtl_sources(root))} {models} "
                         f"--top {top} -G CFG=lbs_pkg::LBS_CFG_{config}\n"
                         f"prep -flatten -top {top}\n{cuts}{purge}memory_map\nopt_clean\n")
    sections = [f"[{side}]\n{script}" for side, script in scripts.items()]
    names = state_and_ports(scripts["gold"].replace("\n", "; "), work)
    if names is None:
        message = f"reading the RTL failed: {work / 'gold.log'}\n"
        (work / f"{config.lower()}.log").write_text(message)
        return False
    sections.append(f"[match {top}]\nnodefault\n" +
                    "".join(f"gold-match /{re.escape(name)}/\n" for name in names))
    # One partition for the whole unit: a start of sby per net costs more than the proof
    sections.append(f"[partition {top}]\nmerge *\n")
    # The sat strategy of eqy passed a changed register input in a trial, so sby proves it
    sections.append("[strategy formal]\nuse sby\ndepth 2\nengine smtbmc bitwuzla\n")
    job = work / f"{config.lower()}.eqy"
    job.write_text("\n".join(sections))
    try:
        process = subprocess.Popen(["eqy", "-f", "-k", "-j", str(jobs), job.name], cwd=work,
                                   stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                                   env={**os.environ, "TMPDIR": "/tmp"}, start_new_session=True)
    except OSError as error:
        (work / f"{config.lower()}.log").write_text(f"{error}\n")
        return False
    try:
        output, _ = process.communicate(timeout=timeout)
    except subprocess.TimeoutExpired:
        kill_tree(process.pid)
        output, _ = process.communicate()
        output += f"\nwall-clock limit of {timeout} s reached\n"
        (work / f"{config.lower()}.log").write_text(output)
        return False
    (work / f"{config.lower()}.log").write_text(output)
    return process.returncode == 0


def prove_rows(args):
    ids = args.ids.replace(",", " ").split()
    rows = [r for r in read_table(Path(args.table)) if r["id"] in ids]
    failed = 0
    total = 0
    for row in rows:
        folder = Path(args.work) / "proofs" / row["id"]
        number, note = prepare(row, folder)
        if number is None:
            print(f"FAIL  {row['id']}  line gone")
            failed += 1
            continue
        scope = proof_scope(row)
        configs = args.configs.replace(",", " ").split() if args.configs else scope["configs"]
        for config in configs:
            ok = prove(row, config, folder, args.jobs, args.proof_timeout)
            log = folder / "eqy" / f"{config.lower()}.log"
            print(f"{'PASS' if ok else 'FAIL'}  {row['id']}  {scope['top']}  {config}  ({log})",
                  flush=True)
            failed += not ok
            total += 1
    print(f"{total - failed} passed, {failed} failed")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="draw lines into a new table")
    draw_parser.add_argument("--out", default=str(TABLE))
    draw_parser.add_argument("--seed", type=int, default=SEED)
    draw_parser.add_argument("--control", type=int, default=15)
    draw_parser.add_argument("--data", type=int, default=15)
    draw_parser.add_argument("--add", action="store_true",
                             help="append rows to an existing table")
    draw_parser.add_argument("--list", action="store_true",
                             help="print the candidate lines and stop")

    run_parser = commands.add_parser("run", help="run every selected mutant against its test")
    run_parser.add_argument("--table", default=str(TABLE))
    run_parser.add_argument("--runner", required=True,
                            help="test runner command; -k, --work-root and --rtl-root are added")
    run_parser.add_argument("--units", default="")
    run_parser.add_argument("--ids", default="")
    run_parser.add_argument("-j", "--jobs", type=int, default=2)
    run_parser.add_argument("--work", default=str(WORK))
    run_parser.add_argument("--record", action="store_true",
                            help="write each verdict into the table's status column")
    run_parser.add_argument("--search", action="store_true",
                            help="run a survivor against every test that compiles its file")
    run_parser.add_argument("--proof-timeout", type=int, default=PROOF_TIMEOUT,
                            help="wall-clock limit of one equivalence proof (s)")

    prove_parser = commands.add_parser("prove", help="prove mutants equivalent with eqy")
    prove_parser.add_argument("--table", default=str(TABLE))
    prove_parser.add_argument("--ids", required=True)
    prove_parser.add_argument("--configs", default="",
                              help="configurations, instead of those of the row's proof")
    prove_parser.add_argument("-j", "--jobs", type=int, default=4)
    prove_parser.add_argument("--work", default=str(WORK))
    prove_parser.add_argument("--proof-timeout", type=int, default=PROOF_TIMEOUT,
                              help="wall-clock limit of one equivalence proof (s)")

    args = parser.parse_args()
    handlers = {"draw": draw, "run": run, "prove": prove_rows}
    return handlers[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
