#!/usr/bin/env python3
# Mutant draw

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
UNITS = os.path.join(ROOT, "dv", "mutants", "units.tsv")
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
TABLE_HEADER = """\
# Mutant table
#
# Every row is a deliberate test bug. It is applied to a copy of the RTL under
# the build folder, never to the product, and its test must fail on it. Rows
# are appended by the draw and leave only when they do not build or their line
# is gone.
"""
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "status",
           "reason"]

# Name parts that mark a signal as control
CONTROL_WORDS = {
    "valid", "ready", "state", "enable", "count", "pointer", "fire", "push", "pop", "grant",
    "request", "req", "advance", "issue", "done", "free", "start", "started", "active", "flush",
    "write", "release", "consume", "credit", "available", "owed", "path", "upper", "eligible",
    "writeback", "merge", "needs", "taken", "busy", "stall", "full", "empty", "kind", "next",
}

# Name parts that keep a signal in the datapath even so
DATA_WORDS = {"data", "wdata", "rdata", "payload"}

STRUCTURE = re.compile(
    r"^(end|begin|else|endcase|endgenerate|generate|end\s+else|else\s+begin|end\s+else\s+begin)"
    r"(\s*:\s*\w+)?$|^always_(comb|ff|latch)\b.*$|^always\b.*$|^initial\b.*$|^final\b.*$")
INSTANCE = re.compile(r"^\w+\s*#\s*\($|^\)\s*\w+\s*\($|^\w+\s+\w+\s*\($|^\);$|^\)$")
DECLARATION = re.compile(
    r"^(?!return\b|assign\b|break\b|continue\b)[A-Za-z_][\w:]*(\s+(unsigned|signed))?"
    r"(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*"
    r"(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*;$")
CASE_ITEM = re.compile(r"^(default|[A-Za-z_][\w]*(::\w+)?|\d+'[bdhBDH][0-9a-fA-F_]+)"
                       r"(\s*,\s*[\w:']+)*\s*:(?!:)")
ASSIGNMENT = re.compile(
    r"^(?:assign\s+)?(?P<lhs>[A-Za-z_][\w]*(?:\s*\[[^\]]*\])*(?:\.[A-Za-z_]\w*(?:\s*\[[^\]]*\])*)*)"
    r"\s*(?P<op><=|=|\|=|&=|\^=|\+=|-=)(?!=)")
CONNECTION = re.compile(r"^\.(?P<port>\w+)\s*\(")
KEYWORD = re.compile(r"\b(if|case|casez|unique|priority|for|while)\b")


def read_units():
    units = {}
    with open(UNITS) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            fields = line.split("\t")
            if fields[0] == "unit":
                header = fields
                continue
            units[fields[0]] = dict(zip(header, fields))
    return units


def read_table():
    comments = []
    rows = []
    if not os.path.exists(TABLE):
        return comments, rows
    with open(TABLE) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#") or not line:
                comments.append(line)
            elif line.startswith("id\t"):
                continue
            else:
                rows.append(dict(zip(COLUMNS, line.split("\t"))))
    return comments, rows


def control_name(name):
    parts = set(re.split(r"[^A-Za-z0-9]+|_", name.lower()))
    return bool(parts & CONTROL_WORDS) and not parts & DATA_WORDS


def classify(code):
    """Control or datapath for one statement start."""
    if KEYWORD.search(code) or CASE_ITEM.match(code):
        return "control"
    match = ASSIGNMENT.match(code)
    if match:
        lhs = re.sub(r"\[[^\]]*\]", "", match.group("lhs"))
        return "control" if control_name(lhs.split(".")[-1]) else "datapath"
    match = CONNECTION.match(code)
    if match:
        return "control" if control_name(match.group("port")) else "datapath"
    return "datapath"


def candidates(path):
    """Logic lines of one file, as (number, text, class)."""
    found = []
    synthesis_stack = []
    header = False
    macro_depth = 0
    declaration = False
    typedef_depth = 0
    statement_class = None
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0].strip()

        # Skip multi-line macro calls, declarations and headers
        if macro_depth > 0:
            macro_depth += code.count("(") - code.count(")")
            continue
        if typedef_depth > 0:
            typedef_depth += code.count("{") - code.count("}")
            continue
        if declaration:
            declaration = ";" not in code
            continue
        if header:
            header = not code.endswith(");")
            continue
        if not code:
            continue

        # Track code that synthesis never sees
        if code.startswith("`"):
            directive = code.split()[0]
            if directive in ("`ifdef", "`ifndef"):
                synthesis_stack.append(
                    "skip" if code.split()[1:2] == ["SYNTHESIS"] and directive == "`ifndef"
                    else "other")
            elif directive == "`else" and synthesis_stack:
                top = synthesis_stack.pop()
                synthesis_stack.append("keep" if top == "skip" else top)
            elif directive == "`endif" and synthesis_stack:
                synthesis_stack.pop()
            elif "(" in code:
                macro_depth = code.count("(") - code.count(")")
            continue
        if "skip" in synthesis_stack:
            continue

        if re.match(r"^(module|interface|program)\b", code):
            header = not code.endswith(";")
            continue
        if re.match(r"^(package|endpackage|endmodule|endfunction|endtask|endinterface|import)\b",
                    code):
            continue
        if re.match(r"^(function|task)\b", code):
            continue
        if code.startswith("typedef"):
            typedef_depth = code.count("{") - code.count("}")
            continue
        if re.match(r"^(localparam|parameter)\b", code):
            declaration = ";" not in code
            continue
        if DECLARATION.match(code) or STRUCTURE.match(code) or INSTANCE.match(code):
            statement_class = None
            continue

        # Classify a statement by its first line
        if statement_class is None:
            line_class = classify(code)
        else:
            line_class = statement_class
        if code.endswith(";") or code.endswith("begin") or re.search(r"begin\s*:\s*\w+$", code) \
                or code.endswith(",") or code.endswith(")"):
            statement_class = None
        else:
            statement_class = line_class
        if "\t" in text:
            continue
        found.append((number, text, line_class))
    return found


# Fault operators, in their fixed order
def protected_span(code):
    match = ASSIGNMENT.match(code.lstrip())
    if not match:
        # A case item assigns after its label
        item = CASE_ITEM.match(code.lstrip())
        if item:
            rest = code.lstrip()[item.end():]
            offset = len(code) - len(code.lstrip()) + item.end()
            inner = ASSIGNMENT.match(rest.lstrip())
            if inner:
                start = offset + len(rest) - len(rest.lstrip()) + inner.start("op")
                return (start, start + len(inner.group("op")))
        return None
    start = len(code) - len(code.lstrip()) + match.start("op")
    return (start, start + len(match.group("op")))


def bracket_depths(code):
    depths = []
    depth = 0
    for char in code:
        if char == "]":
            depth -= 1
        depths.append(depth)
        if char == "[":
            depth += 1
    return depths


def sites(code):
    """Every (operator, start, end, replacement) that applies to the code."""
    span = protected_span(code)
    depths = bracket_depths(code)
    found = []

    def add(operator, start, end, replacement):
        if span and start < span[1] and end > span[0]:
            return
        found.append((operator, start, end, replacement))

    for match in re.finditer(r"==|!=", code):
        add("eq-ne", match.start(), match.end(), "!=" if match.group() == "==" else "==")
    for match in re.finditer(r"&&|\|\|", code):
        add("and-or", match.start(), match.end(), "||" if match.group() == "&&" else "&&")
    for match in re.finditer(r"!(?!=)|~(?![&|^])", code):
        add("drop-not", match.start(), match.end(), "")
    for match in re.finditer(r"(?<![<])<=|(?<![<])<(?![<=])", code):
        add("lt-le", match.start(), match.end(), "<" if match.group() == "<=" else "<=")
    for match in re.finditer(r"(?<![->=>])>=|(?<![->=>])>(?![>=])", code):
        add("gt-ge", match.start(), match.end(), ">" if match.group() == ">=" else ">=")
    for match in re.finditer(r"(?<=[\w)\]'])\s*([+-])(?![+\-:=>])", code):
        position = match.start(1)
        if depths[position] == 0 and code[position - 1:position + 1] not in ("++", "--"):
            add("plus-minus", position, position + 1, "-" if match.group(1) == "+" else "+")
    for match in re.finditer(r"1'b[01]|(?<![\w'])'[01](?!\w)", code):
        token = match.group()
        flipped = token[:-1] + ("0" if token[-1] == "1" else "1")
        add("const-flip", match.start(), match.end(), flipped)
    for match in re.finditer(r"(?<![|&])([|&])(?![|&=\->])", code):
        add("or-and", match.start(), match.end(), "&" if match.group() == "|" else "|")
    for match in re.finditer(r"\^(?!=)", code):
        add("xor-or", match.start(), match.end(), "|")
    for match in re.finditer(r"(?<=[\w\]])\[([^\[\]:]+)\]", code):
        if depths[match.start()] == 0 and "+:" not in match.group() and "-:" not in match.group():
            add("index-plus-one", match.start(1), match.end(1), match.group(1) + " + 1")
    return found


OPERATORS = ["eq-ne", "and-or", "drop-not", "lt-le", "gt-ge", "plus-minus", "const-flip",
             "or-and", "xor-or", "index-plus-one"]


def seeded(seed, key, count):
    digest = hashlib.sha256(f"{seed}:{key}".encode()).hexdigest()
    return int(digest, 16) % count


def mutate(seed, key, text):
    """Pick one fault for the line, or None when no operator applies."""
    code_end = text.find("//")
    code = text if code_end < 0 else text[:code_end]
    found = sites(code)
    if not found:
        return None
    applicable = [operator for operator in OPERATORS if any(site[0] == operator for site in found)]
    operator = applicable[seeded(seed, key + ":operator", len(applicable))]
    choices = [site for site in found if site[0] == operator]
    _, start, end, replacement = choices[seeded(seed, key + ":site", len(choices))]
    return operator, text[:start] + replacement + text[end:]


def shuffled(entries, seed):
    """Order the numbered entries with shuf and a fixed random source."""
    with tempfile.NamedTemporaryFile("w", delete=False) as source:
        source.write((seed + "\n") * (1 << 16))
        source_name = source.name
    try:
        result = subprocess.run(["shuf", f"--random-source={source_name}"],
                                input="".join(entry + "\n" for entry in entries),
                                capture_output=True, text=True, check=True)
    finally:
        os.unlink(source_name)
    return result.stdout.split("\n")[:-1]


def unit_candidates(unit):
    folder = os.path.join(ROOT, unit["rtl"])
    files = sorted(name for name in os.listdir(folder) if name.endswith(".sv"))
    listing = []
    for name in files:
        relative = os.path.join(unit["rtl"], name)
        for number, text, line_class in candidates(os.path.join(ROOT, relative)):
            listing.append((relative, number, text, line_class))
    return listing


def test_command(unit, relative):
    cell = os.path.basename(relative)[:-len(".sv")]
    if cell.startswith("au_"):
        cell = cell[len("au_"):]
    return unit["test"].replace("{cell}", cell)


def main():
    parser = argparse.ArgumentParser(description="Draw the mutants of one unit.")
    parser.add_argument("unit")
    parser.add_argument("--list", action="store_true",
                        help="print the classified candidate lines and draw nothing")
    parser.add_argument("--top-up", action="store_true",
                        help="draw only the rows that the unit lacks of its share, after rows "
                             "left the table")
    arguments = parser.parse_args()

    units = read_units()
    if arguments.unit not in units:
        sys.exit(f"draw: unknown unit {arguments.unit}")
    unit = units[arguments.unit]
    if not os.path.isdir(os.path.join(ROOT, unit["rtl"])):
        sys.exit(f"draw: {unit['rtl']} does not exist yet")

    # List the candidates
    listing = unit_candidates(unit)
    if arguments.list:
        for relative, number, text, line_class in listing:
            print(f"{line_class:8} {relative}:{number}: {text.strip()}")
        return

    comments, rows = read_table()
    own = [row for row in rows if row["unit"] == arguments.unit]
    if own and not arguments.top_up:
        sys.exit(f"draw: {arguments.unit} already has rows, and a unit is drawn once")

    # Draw each class in its own shuffled order. A top-up draws the rows missing
    # from each class and skips the lines that rows already hold.
    share = int(unit["share"])
    wanted = {"control": int(unit["control"]), "datapath": share - int(unit["control"])}
    held = set()
    for row in own:
        wanted[row["class"]] -= 1
        held.add((row["file"], int(row["line"])))
    wanted = {line_class: max(0, count) for line_class, count in wanted.items()}
    if not any(wanted.values()):
        sys.exit(f"draw: {arguments.unit} has its whole share")
    drawn = []
    for line_class in ("control", "datapath"):
        entries = [f"{index}\t{relative}:{number}"
                   for index, (relative, number, _, kind) in enumerate(listing, start=1)
                   if kind == line_class]
        print(f"draw: {arguments.unit} {line_class}: {len(entries)} candidate lines, "
              f"drawing {wanted[line_class]}")
        taken = 0
        for entry in shuffled(entries, unit["seed"]):
            if taken == wanted[line_class]:
                break
            relative, number, text, _ = listing[int(entry.split("\t")[0]) - 1]
            if (relative, number) in held:
                continue
            fault = mutate(unit["seed"], f"{relative}:{number}", text)
            if fault is None:
                print(f"draw: {relative}:{number} takes no operator, next line")
                continue
            drawn.append((relative, number, line_class, fault[0], text, fault[1]))
            taken += 1
        if taken < wanted[line_class]:
            sys.exit(f"draw: only {taken} {line_class} lines take an operator")

    # Append the rows
    numbers = [int(row["id"][1:]) for row in rows]
    next_id = max(numbers, default=0) + 1
    new_file = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if new_file:
            handle.write(TABLE_HEADER + "\t".join(COLUMNS) + "\n")
        for relative, number, line_class, operator, old, new in drawn:
            row = [f"M{next_id:02d}", arguments.unit, relative, str(number), line_class, operator,
                   old, new, test_command(unit, relative), "drawn", ""]
            handle.write("\t".join(row) + "\n")
            print(f"draw: M{next_id:02d} {relative}:{number} {line_class} {operator}")
            next_id += 1


if __name__ == "__main__":
    main()
