#!/usr/bin/env python3
# ============================================================================
# draw.py : draw mutant lines and their faults
# ============================================================================

import argparse
import fnmatch
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

import table

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

OPERATORS = [
    "cond-invert",
    "eq-swap",
    "rel-bound",
    "add-sub",
    "and-or",
    "term-drop",
    "const-flip",
    "const-step",
    "hold-reg",
]

CONTROL_WORDS = {
    "valid", "ready", "state", "st", "fsm", "count", "cnt", "ptr", "wptr",
    "rptr", "credit", "credits", "full", "empty", "grant", "gnt", "busy",
    "req", "request", "ack", "done", "start", "last", "first", "stall",
    "push", "pop", "fire", "level", "used", "pend", "pending", "issue",
    "retire", "alloc", "head", "tail", "active", "held", "hold", "space",
    "free", "eligible", "idle", "rows",
}
CONTROL_SUFFIXES = ("valid", "ready", "ptr", "cnt", "count")

DECLARATION_WORDS = {
    "module", "endmodule", "interface", "endinterface", "package",
    "endpackage", "import", "export", "input", "output", "inout", "ref",
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "shortint",
    "longint", "real", "time", "genvar", "parameter", "localparam",
    "typedef", "struct", "union", "enum", "function", "endfunction", "task",
    "endtask", "var", "const", "automatic", "static", "modport", "clocking",
    "endclocking",
}
ASSERTION_WORDS = {
    "assert", "assume", "cover", "restrict", "property", "endproperty",
    "sequence", "endsequence", "expect",
}
SKIPPED_DEFINES = re.compile(r"SYNTHESIS|FORMAL|ASSERT|SIMULATION|VERILATOR")

TOKEN = re.compile(
    r"(?P<num>\d+\s*'[sS]?[bodhBODH][0-9a-fA-FxXzZ_?]+|'[01xXzZ](?![\w(])|\d[\d_]*)"
    r"|(?P<id>[A-Za-z_$][\w$]*)"
    r"|(?P<op>\|->|\|=>|===|!==|==|!=|<<<|>>>|<<|>>|<=|>=|&&|\|\||->|\+:|-:|\+\+|--"
    r"|\+=|-=|::|[-+*/%<>&|^~!?:=,;()\[\]{}#@.'`])"
    r"|(?P<space>\s+)"
    r"|(?P<other>.)"
)

PRECEDENCE = {
    "*": 11, "/": 11, "%": 11, "+": 10, "-": 10, "<<": 9, ">>": 9, "<<<": 9,
    ">>>": 9, "<": 8, "<=": 8, ">": 8, ">=": 8, "==": 7, "!=": 7, "===": 7,
    "!==": 7, "&": 6, "^": 5, "|": 4, "&&": 3, "||": 2,
}
OPENERS = {"(": ")", "[": "]", "{": "}"}
CLOSERS = {")", "]", "}"}
STOPS = {"?", ":", ",", ";", "=", "+:", "-:"}


class Token:
    def __init__(self, kind, text, start, depth):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = start + len(text)
        self.depth = depth


# ============================================================================
# Source scanning
# ============================================================================
def mask_line(text, in_block):
    """Blank comments and string bodies, keeping every column in place."""
    out = list(text)
    index = 0
    in_string = False
    while index < len(text):
        pair = text[index:index + 2]
        if in_block:
            if pair == "*/":
                out[index] = out[index + 1] = " "
                index += 2
                in_block = False
                continue
            out[index] = " "
        elif in_string:
            if text[index] == "\\":
                out[index] = " "
                if index + 1 < len(text):
                    out[index + 1] = " "
                index += 2
                continue
            if text[index] == '"':
                in_string = False
            else:
                out[index] = " "
        elif pair == "//":
            for rest in range(index, len(text)):
                out[rest] = " "
            break
        elif pair == "/*":
            out[index] = out[index + 1] = " "
            index += 2
            in_block = True
            continue
        elif text[index] == '"':
            in_string = True
        index += 1
    return "".join(out), in_block


def tokenize(code, depth):
    tokens = []
    for match in TOKEN.finditer(code):
        kind = match.lastgroup
        if kind == "space":
            continue
        text = match.group()
        if kind == "op" and text in CLOSERS:
            depth -= 1
        tokens.append(Token(kind, text, match.start(), depth))
        if kind == "op" and text in OPENERS:
            depth += 1
    return tokens, depth


def is_operand_end(token):
    if token is None:
        return False
    return token.kind in ("id", "num") or token.text in CLOSERS


def binary_tokens(tokens):
    """Tokens of binary operators, with unary and reduction uses left out."""
    found = []
    for index, token in enumerate(tokens):
        previous = tokens[index - 1] if index else None
        if token.kind == "op" and token.text in PRECEDENCE and is_operand_end(previous):
            found.append(index)
    return found


def operand_span(tokens, index, step):
    """Column span of the operand on one side of the binary operator at index."""
    level = PRECEDENCE[tokens[index].text]
    inward, outward = (OPENERS, CLOSERS) if step > 0 else (CLOSERS, OPENERS)
    nest = 0
    position = index + step
    first = None
    last = None
    while 0 <= position < len(tokens):
        token = tokens[position]
        if token.text in outward:
            if nest == 0:
                break
            nest -= 1
        elif token.text in inward:
            nest += 1
        elif nest == 0 and token.kind == "op":
            if token.text in STOPS or token.text == "<=":
                break
            if token.text in PRECEDENCE and PRECEDENCE[token.text] <= level:
                if is_operand_end(tokens[position - 1]):
                    break
        if first is None:
            first = position
        last = position
        position += step
    if first is None or nest != 0:
        return None
    low, high = sorted((first, last))
    return tokens[low].start, tokens[high].end


def in_part_select(tokens):
    """Indices of tokens inside a [msb:lsb] range, whose width a fault would change."""
    inside = set()
    stack = []
    for index, token in enumerate(tokens):
        if token.text in OPENERS:
            stack.append([index, token.text == "[", False])
        elif token.text in CLOSERS and stack:
            opener, square, ranged = stack.pop()
            if square and ranged:
                inside.update(range(opener + 1, index))
        elif stack and token.text == ":":
            stack[-1][2] = True
    return inside


def matching_close(tokens, index):
    depth = tokens[index].depth
    for position in range(index + 1, len(tokens)):
        if tokens[position].text == ")" and tokens[position].depth == depth:
            return position
    return None


def assignment_split(tokens, continuing):
    """Index of the assignment operator that starts this line's statement."""
    if continuing:
        return None
    for index, token in enumerate(tokens):
        if token.depth != 0 or token.kind != "op":
            continue
        if token.text in ("<=", "="):
            return index
        if token.text in ("?", "==", "!=", "&&", "||"):
            return None
    return None


def lvalue_start(tokens, index):
    position = index - 1
    while position >= 0:
        token = tokens[position]
        if token.text == "]":
            depth = token.depth
            while position >= 0 and not (tokens[position].text == "[" and tokens[position].depth == depth):
                position -= 1
            position -= 1
            continue
        if token.kind == "id" or token.text == ".":
            position -= 1
            continue
        break
    return position + 1


def sites(code, tokens, continuing, registers):
    """Every (operator, start, end, replacement) that applies to the line."""
    found = []
    split = assignment_split(tokens, continuing)

    for index, token in enumerate(tokens):
        if token.kind == "id" and token.text == "if" and index + 1 < len(tokens) and tokens[index + 1].text == "(":
            close = matching_close(tokens, index + 1)
            if close is not None:
                inner = code[tokens[index + 1].end:tokens[close].start]
                start = tokens[index + 1].start
                found.append(("cond-invert", start, tokens[close].end, f"(!({inner.strip()}))"))

    for index in binary_tokens(tokens):
        token = tokens[index]
        text = token.text
        if text == "<=" and index == split:
            continue
        if text in ("==", "!="):
            found.append(("eq-swap", token.start, token.end, "!=" if text == "==" else "=="))
        swap = {"<": "<=", ">": ">=", "<=": "<", ">=": ">"}
        if text in swap:
            found.append(("rel-bound", token.start, token.end, swap[text]))
        if text in ("+", "-"):
            found.append(("add-sub", token.start, token.end, "-" if text == "+" else "+"))
        if text in ("&&", "||"):
            found.append(("and-or", token.start, token.end, "||" if text == "&&" else "&&"))
        if text in ("&&", "||", "&", "|"):
            right = operand_span(tokens, index, 1)
            left = operand_span(tokens, index, -1)
            if right is not None:
                found.append(("term-drop", tokens[index - 1].end, right[1], ""))
            elif left is not None:
                found.append(("term-drop", left[0], len(code), ""))

    ranged = in_part_select(tokens)
    for index, token in enumerate(tokens):
        if token.kind != "num" or index in ranged:
            continue
        following = tokens[index + 1] if index + 1 < len(tokens) else None
        flat = token.text.replace(" ", "")
        flip = re.fullmatch(r"(1'[bdh]|')([01])", flat)
        if flip:
            found.append(("const-flip", token.start, token.end, flip.group(1) + ("1" if flip.group(2) == "0" else "0")))
            continue
        if following is not None and following.text == "'":
            continue
        sized = re.fullmatch(r"(\d+)'([sS]?)[dD]([\d_]+)", flat)
        if sized:
            width = int(sized.group(1))
            value = int(sized.group(3).replace("_", ""))
            value = value + 1 if value + 1 < (1 << width) else value - 1
            found.append(("const-step", token.start, token.end, f"{width}'{sized.group(2)}d{value}"))
        elif re.fullmatch(r"\d[\d_]*", flat):
            found.append(("const-step", token.start, token.end, str(int(flat.replace("_", "")) + 1)))

    if split is not None:
        semicolon = [t for t in tokens[split + 1:] if t.text == ";" and t.depth == 0]
        if semicolon and semicolon[0] is tokens[-1]:
            left = lvalue_start(tokens, split)
            if left < split:
                target = code[tokens[left].start:tokens[split - 1].end]
                value = code[tokens[split].end:semicolon[0].start].strip()
                base = tokens[left].text
                if tokens[split].text == "<=":
                    held = target
                elif base.endswith("_nxt") and base[:-4] + "_r" in registers:
                    held = base[:-4] + "_r" + code[tokens[left].end:tokens[split - 1].end]
                else:
                    held = None
                if held is not None and value != held:
                    found.append(("hold-reg", tokens[split].end, semicolon[0].start, " " + held))
    return found


def is_control(tokens):
    for token in tokens:
        if token.kind != "id":
            continue
        for word in token.text.lower().split("_"):
            if word in CONTROL_WORDS or word.endswith(CONTROL_SUFFIXES):
                return True
    return False


def scan_file(path):
    """Candidate lines of one file: (line number, text, kind, sites)."""
    with open(path, encoding="utf-8") as handle:
        lines = handle.read().splitlines()
    registers = set()
    for text in lines:
        registers.update(re.findall(r"\b\w+_r\b", text))

    candidates = []
    in_block = False
    skip_stack = []
    skip_statement = False
    skip_block = 0
    depth = 0
    continuing = False

    for number, text in enumerate(lines, 1):
        code, in_block = mask_line(text, in_block)
        stripped = code.strip()

        directive = re.match(r"`(ifdef|ifndef|elsif|else|endif)\b\s*(\w*)", stripped)
        if directive:
            word, name = directive.groups()
            if word in ("ifdef", "ifndef"):
                skipped = bool(SKIPPED_DEFINES.search(name))
                skip_stack.append([skipped, word == "ifdef"])
            elif word in ("else", "elsif") and skip_stack:
                skip_stack[-1][1] = not skip_stack[-1][1]
            elif word == "endif" and skip_stack:
                skip_stack.pop()
            continue
        if not stripped or stripped.startswith("`"):
            continue
        if any(skipped for skipped, _ in skip_stack):
            continue

        tokens, depth_after = tokenize(code, depth)
        words = [t.text for t in tokens if t.kind == "id"]
        first = words[0] if words and tokens[0].kind == "id" else ""
        line_continuing = continuing or depth > 0

        ends_statement = any(t.text == ";" and t.depth == 0 for t in tokens)
        depth = 0 if ends_statement else depth_after
        last = tokens[-1].text if tokens else ""
        opened = assignment_split(tokens, line_continuing) is not None
        continuing = not ends_statement and (
            depth > 0 or opened or last in PRECEDENCE or last in ("?", "=", "(", ",")
        )

        if skip_block:
            skip_block += words.count("begin") - words.count("end")
            continue
        if first in ("initial", "final"):
            skip_block = max(0, words.count("begin") - words.count("end"))
            continue
        if skip_statement:
            skip_statement = not ends_statement
            continue
        statement_start = not line_continuing
        label = len(tokens) > 2 and tokens[0].kind == "id" and tokens[1].text == ":"
        if set(words) & ASSERTION_WORDS or (label and set(words[1:2]) & ASSERTION_WORDS):
            skip_statement = not ends_statement
            continue
        if first in DECLARATION_WORDS and not (len(tokens) > 1 and tokens[1].text == "'"):
            skip_statement = not ends_statement
            continue
        if statement_start and re.fullmatch(
            r"\s*\w+(::\w+)?\s*(\[[^\]]*\]\s*)*\w+\s*(\[[^\]]*\]\s*)*(,\s*\w+\s*(\[[^\]]*\]\s*)*)*;\s*", code
        ):
            continue
        if first == "for":
            continue
        if re.search(r"\bif\s*\(\s*!?\s*\w*rst\w*\s*\)", code):
            continue
        if any(w.startswith("$") and w not in ("$clog2", "$signed", "$unsigned", "$bits") for w in words):
            continue

        found = sites(code, tokens, line_continuing, registers)
        if found:
            kind = "control" if is_control(tokens) else "data"
            candidates.append((number, text, kind, found))
    return candidates


# ============================================================================
# Units and files
# ============================================================================
def unit_of(path):
    """Test name for an RTL file, or None when no unit test covers it."""
    tests = sorted(
        (os.path.basename(os.path.dirname(p)) for p in glob.glob(os.path.join(ROOT, "dv/unit/*/unit.mk"))),
        key=len,
        reverse=True,
    )
    stem = os.path.basename(path)[len("fdb_"):-len(".sv")]
    for name in tests:
        if stem == name or stem.startswith(name + "_"):
            return name
    folder = os.path.basename(os.path.dirname(path))
    return folder if folder in tests else None


def is_generated(path):
    with open(path, encoding="utf-8") as handle:
        head = handle.read(2000)
    return re.search(r"^\s*//.*\bgenerated\b", head, re.IGNORECASE | re.MULTILINE) is not None


def listed_files():
    listed = set()
    for path in glob.glob(os.path.join(ROOT, "rtl/*.f")) + glob.glob(os.path.join(ROOT, "rtl/*/*.f")):
        with open(path, encoding="utf-8") as handle:
            listed.update(line.strip() for line in handle if line.strip().endswith(".sv"))
    return listed


def source_files(units, patterns):
    listed = listed_files()
    chosen = []
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl/*/fdb_*.sv"))):
        relative = os.path.relpath(path, ROOT)
        if relative.endswith("_pkg.sv") or relative not in listed or is_generated(path):
            continue
        if patterns and not any(fnmatch.fnmatchcase(relative, pattern) for pattern in patterns):
            continue
        unit = unit_of(path)
        if unit is None or (units and unit not in units):
            continue
        chosen.append((relative, unit))
    return chosen


def changed_lines(relative, revision):
    """Line numbers of the file that differ from the given revision, new files whole."""
    known = subprocess.run(["git", "-C", ROOT, "cat-file", "-e", f"{revision}:{relative}"], capture_output=True)
    if known.returncode != 0:
        return None
    diff = subprocess.run(
        ["git", "-C", ROOT, "diff", "--no-color", "--no-ext-diff", "-U0", revision, "--", relative],
        capture_output=True,
        text=True,
        check=True,
    ).stdout
    numbers = set()
    for start, count in re.findall(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.MULTILINE):
        first = int(start)
        numbers.update(range(first, first + (1 if count == "" else int(count))))
    return numbers


# ============================================================================
# Draw
# ============================================================================
def random_file(seed, salt, folder):
    """Random bytes for shuf, expanded from the seed so that a draw repeats."""
    path = os.path.join(folder, f"random-{salt}")
    with open(path, "wb") as handle:
        handle.write(hashlib.shake_256(f"{seed}/{salt}".encode()).digest(1 << 20))
    return path


def shuf(items, count, source):
    if count == 0 or not items:
        return []
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="\n".join(items) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return result.stdout.split()


def pick(seed, key, choices):
    digest = hashlib.sha256(f"{seed}|{key}".encode()).digest()
    return choices[int.from_bytes(digest[:8], "big") % len(choices)]


def read_seed(path, first_id):
    """Seed of a draw and its name: the line that names the draw's first row
    id, otherwise the first line, which seeded every draw before the first
    such line."""
    with open(path, encoding="utf-8") as handle:
        lines = [text.strip() for text in handle if text.strip()]
    for text in lines[1:]:
        name, _, value = text.partition(" ")
        if name == first_id:
            return value.strip(), f"seed line {first_id} of dv/mutants/seed"
    return lines[0], "seed file dv/mutants/seed"


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into the mutation table.")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv/mutants/mutants.tsv"))
    parser.add_argument("--count", type=int, default=30, help="rows to add, half of them control")
    parser.add_argument("--unit", action="append", default=[], help="draw from this unit only")
    parser.add_argument("--file", action="append", default=[], help="draw from files matching this pattern only")
    parser.add_argument("--since", help="draw only lines added or changed since this git revision")
    parser.add_argument("--seed-file", default=os.path.join(ROOT, "dv/mutants/seed"))
    parser.add_argument("--candidates", help="write every candidate line to this file")
    args = parser.parse_args()

    notes, rows = table.read(args.table)
    taken = {(row["file"], row["old"]) for row in rows}
    numbers = [int(row["id"][1:]) for row in rows if re.fullmatch(r"m\d+", row["id"])]
    next_number = max(numbers, default=0) + 1
    first_id = f"m{next_number:03d}"
    seed, seed_name = read_seed(args.seed_file, first_id)
    if args.since:
        resolved = subprocess.run(
            ["git", "-C", ROOT, "rev-parse", "--verify", "--quiet", f"{args.since}^{{commit}}"],
            capture_output=True,
            text=True,
        )
        if resolved.returncode != 0:
            sys.exit(f"draw: {args.since} is no commit")
        args.since = resolved.stdout.strip()

    pool = {"control": [], "data": []}
    details = {}
    for relative, unit in source_files(set(args.unit), args.file):
        changed = changed_lines(relative, args.since) if args.since else None
        for number, text, kind, found in scan_file(os.path.join(ROOT, relative)):
            if (relative, text) in taken:
                continue
            if changed is not None and number not in changed:
                continue
            key = f"{relative}:{number}"
            pool[kind].append(key)
            details[key] = (relative, number, text, kind, unit, found)

    if args.candidates:
        with open(args.candidates, "w", encoding="utf-8") as handle:
            for key in sorted(details, key=lambda k: (details[k][0], details[k][1])):
                relative, number, text, kind, unit, found = details[key]
                operators = ",".join(sorted({site[0] for site in found}))
                handle.write(f"{key}\t{kind}\t{operators}\t{text.strip()}\n")

    control_count = (args.count + 1) // 2
    data_count = args.count - control_count
    for kind, count in (("control", control_count), ("data", data_count)):
        if len(pool[kind]) < count:
            sys.exit(f"draw: only {len(pool[kind])} {kind} lines for {count} rows")

    drawn = []
    with tempfile.TemporaryDirectory() as folder:
        for kind, count in (("control", control_count), ("data", data_count)):
            source = random_file(seed, f"m{next_number:03d}-{kind}", folder)
            drawn += shuf(pool[kind], count, source)

    shuf_version = subprocess.run(["shuf", "--version"], capture_output=True, text=True).stdout.splitlines()[0]
    scope = "".join(f", --file {pattern}" for pattern in args.file) + "".join(f", --unit {name}" for name in args.unit)
    if args.since:
        scope += f", --since {args.since}"
    notes.append(f"Draw {first_id}: {args.count} rows{scope}, {seed_name}, {shuf_version}")

    for key in drawn:
        relative, number, text, kind, unit, found = details[key]
        row_key = f"{relative}|{number}|{text}"
        operator = pick(seed, row_key + "|operator", sorted({site[0] for site in found}, key=OPERATORS.index))
        site = pick(seed, row_key + "|site", [s for s in found if s[0] == operator])
        _, start, end, replacement = site
        rows.append({
            "id": f"m{next_number:03d}",
            "file": relative,
            "line": str(number),
            "unit": unit,
            "kind": kind,
            "operator": operator,
            "target": f"test-{unit}",
            "old": text,
            "new": (text[:start] + replacement + text[end:]).rstrip(),
        })
        next_number += 1

    table.write(args.table, notes, rows)
    print(f"draw: {len(drawn)} rows added to {os.path.relpath(args.table)}")


if __name__ == "__main__":
    main()
