#!/usr/bin/env python3
# Coverage figures and cover points
import argparse
import collections
import os
import re
import sys

LINE_TARGET = 90.0
BRANCH_TARGET = 90.0


def fail(message):
    print(f"coverage: 0 passed, 1 failed ({message})")
    sys.exit(1)


# Read the points of a merged Verilator coverage file
def read_points(path):
    points = []
    try:
        handle = open(path, encoding="utf-8", errors="replace")
    except OSError as error:
        fail(f"cannot read {path} ({error.strerror})")
    with handle:
        header = handle.readline()
        if not header.startswith("# SystemC::Coverage"):
            fail(f"{path} is not a Verilator coverage file")
        for number, text in enumerate(handle, start=2):
            text = text.rstrip("\n")
            if not text:
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                fail(f"{path}:{number} cannot be parsed")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            for key in ("f", "l", "t"):
                if key not in fields:
                    fail(f"{path}:{number} has no '{key}' field")
            fields["count"] = int(match.group(2))
            points.append(fields)
    if not points:
        fail(f"{path} holds no coverage points")
    return points


# Expand a Verilator line list such as 12-14,17 into line numbers
def line_list(text, fallback):
    lines = set()
    for part in (text or "").split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        if not first.isdigit() or (last and not last.isdigit()):
            fail(f"line list '{text}' cannot be parsed")
        lines.update(range(int(first), int(last or first) + 1))
    return lines or {fallback}


# Labels of the test plan's cover points and of the design's AU_COVER points
def cover_labels(text):
    return set(re.findall(r"^\s*(\w+)\s*:\s*cover\s+property", text, re.M))


def design_cover_labels(text):
    return set(re.findall(r"`AU_COVER\(\s*(\w+)\s*,", text))


# Declared design cover points of every RTL source, by file and label
def read_design_covers(root):
    found = set()
    for folder, _, names in os.walk(os.path.join(root, "rtl")):
        for name in sorted(names):
            if not name.endswith((".sv", ".svh")):
                continue
            path = os.path.join(folder, name)
            with open(path, encoding="utf-8") as handle:
                for label in design_cover_labels(handle.read()):
                    found.add((os.path.relpath(path, root), label))
    return found


# Read the exclusions: FILE | TEXT [.. END TEXT] | REASON
def read_exclusions(path, root):
    entries = []
    with open(path, encoding="utf-8") as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split(" | ")]
            if len(parts) != 3 or not all(parts):
                fail(f"{path}:{number} needs FILE | TEXT | REASON")
            file, pattern, reason = parts
            entry = {"file": file, "lines": set(), "label": None, "reason": reason,
                     "where": f"{path}:{number}", "points": 0}
            # A cover point of the test plan or of the design is excluded by its label
            try:
                with open(os.path.join(root, file), encoding="utf-8") as source:
                    text_of_file = source.read()
            except OSError:
                fail(f"{path}:{number} names {file}, which does not exist")
            if file.startswith("dv/cover/"):
                if pattern not in cover_labels(text_of_file):
                    fail(f"{path}:{number} names no cover point of {file}")
                entry["label"] = pattern
                entries.append(entry)
                continue
            if pattern in design_cover_labels(text_of_file):
                entry["label"] = pattern
                entries.append(entry)
                continue
            start, _, end = pattern.partition(" .. ")
            source_lines = text_of_file.split("\n")
            lines = set()
            index = 0
            while index < len(source_lines):
                if start in source_lines[index]:
                    last = index
                    if end:
                        while last < len(source_lines) and end not in source_lines[last]:
                            last += 1
                        if last == len(source_lines):
                            fail(f"{path}:{number} finds no '{end}' after '{start}'")
                    lines.update(range(index + 1, last + 2))
                    index = last
                index += 1
            if not lines:
                fail(f"{path}:{number} matches no line of {file}")
            entry["lines"] = lines
            entries.append(entry)
    return entries


# Read the known misses: FILE | LABEL | REASON, each a declared cover point
def read_known(path, expected):
    known = {}
    try:
        handle = open(path, encoding="utf-8")
    except OSError as error:
        fail(f"cannot read {path} ({error.strerror})")
    with handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split("|")]
            if len(fields) != 3 or not all(fields):
                fail(f"{path}:{number} needs FILE | LABEL | REASON")
            key = (fields[0], fields[1])
            if key not in expected:
                fail(f"{path}:{number} names no cover point of the test plan or the design")
            known[key] = fields[2]
    return known


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", help="cover points known not to be hit yet")
    parser.add_argument("--covers", required=True, nargs="+")
    parser.add_argument("--root", default=".")
    parser.add_argument("--missed", help="file to list the missed points in")
    parser.add_argument("--runs-without-data", type=int, default=0)
    arguments = parser.parse_args()

    points = read_points(arguments.merged)
    exclusions = read_exclusions(arguments.exclusions, arguments.root)

    # Merge the instances of each point, as per-module coverage
    lines = collections.defaultdict(int)
    branches = collections.defaultdict(int)
    covers = collections.defaultdict(int)
    excluded_lines = set()
    for point in points:
        file = os.path.relpath(os.path.join(arguments.root, point["f"]), arguments.root)
        line = int(point["l"])
        kind = point["t"]
        if kind == "user":
            covers[(file, point.get("o", f"line {line}"))] += point["count"]
            continue
        if not file.startswith("rtl/"):
            continue
        entry = next((entry for entry in exclusions
                      if entry["file"] == file and line in entry["lines"]), None)
        if entry:
            entry["points"] += 1
            if kind == "line":
                excluded_lines.update((file, number) for number in line_list(point.get("S"), line))
            continue
        if kind == "line":
            for number in line_list(point.get("S"), line):
                lines[(file, number)] += point["count"]
        elif kind == "branch":
            branches[(file, line, point.get("n", ""), point.get("o", ""))] += point["count"]
        else:
            fail(f"unknown point type '{kind}' at {file}:{line}")
    for key in excluded_lines:
        lines.pop(key, None)

    # Every exclusion must still match a point
    for entry in exclusions:
        if entry["points"] == 0 and not entry["label"]:
            fail(f"{entry['where']} excludes no coverage point")

    # Figures per unit and for the whole RTL
    def unit_of(file):
        return file.split("/")[1] if file.count("/") > 1 else "."

    table = collections.defaultdict(lambda: [0, 0, 0, 0])
    for (file, _), count in lines.items():
        row = table[unit_of(file)]
        row[0] += count > 0
        row[1] += 1
    for (file, *_), count in branches.items():
        row = table[unit_of(file)]
        row[2] += count > 0
        row[3] += 1
    if not table:
        fail("no RTL coverage points")
    total = [sum(row[index] for row in table.values()) for index in range(4)]
    print(f"{'unit':10} {'lines':>15} {'':>7} {'branches':>15} {'':>7}")
    for unit in sorted(table):
        row = table[unit]
        print(f"{unit:10} {row[0]:>7}/{row[1]:<7} {percent(row[0], row[1]):6.1f}%"
              f" {row[2]:>7}/{row[3]:<7} {percent(row[2], row[3]):6.1f}%")
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    print(f"{'rtl':10} {total[0]:>7}/{total[1]:<7} {line_figure:6.1f}%"
          f" {total[2]:>7}/{total[3]:<7} {branch_figure:6.1f}%")
    print(f"coverage: {len(exclusions)} exclusions,"
          f" {sum(entry['points'] for entry in exclusions)} points excluded")

    # Cover points, each named by its label
    expected = set()
    for path in arguments.covers:
        with open(os.path.join(arguments.root, path), encoding="utf-8") as handle:
            for label in cover_labels(handle.read()):
                expected.add((path, label))
    if not expected:
        fail("no cover point is declared")
    design = read_design_covers(arguments.root)
    if not design:
        fail("no design cover point is declared")
    for entry in exclusions:
        if entry["label"]:
            key = (entry["file"], entry["label"])
            entry["points"] = 1
            expected.discard(key)
            design.discard(key)
            print(f"coverage: cover point {entry['label']} excluded"
                  f" ({covers.get(key, 0)} hits): {entry['reason']}")
    missed = sorted(key for key in expected if covers.get(key, 0) == 0)
    hit = len(expected) - len(missed)
    for key in missed:
        state = "not hit" if key in covers else "has no data"
        print(f"coverage: cover point {key[1]} ({key[0]}) {state}")
    print(f"coverage: {hit} of {len(expected)} cover points hit")

    # The designers' own cover points in the RTL are checked alike
    design_missed = sorted(key for key in design if covers.get(key, 0) == 0)
    for key in design_missed:
        state = "not hit" if key in covers else "has no data"
        print(f"coverage: design cover point {key[1]} ({key[0]}) {state}")
    print(f"coverage: {len(design) - len(design_missed)} of {len(design)} design cover points hit")

    # Cover points listed in the known issues as not hit yet are counted
    # apart, as known test failures are, and every other miss still fails
    known = read_known(arguments.known, expected | design) if arguments.known else {}
    for key, reason in sorted(known.items()):
        if key in missed or key in design_missed:
            print(f"coverage: cover point {key[1]} not hit, a known miss: {reason}")
        else:
            print(f"coverage: cover point {key[1]} hit although listed as a known miss")
    known_missed = [key for key in missed + design_missed if key in known]
    missed = [key for key in missed if key not in known]
    design_missed = [key for key in design_missed if key not in known]

    if arguments.missed:
        with open(arguments.missed, "w", encoding="utf-8") as handle:
            for (file, number), count in sorted(lines.items()):
                if count == 0:
                    handle.write(f"line {file}:{number}\n")
            for (file, number, column, comment), count in sorted(branches.items()):
                if count == 0:
                    handle.write(f"branch {file}:{number}:{column} {comment}\n")
            for path, label in missed + design_missed:
                handle.write(f"cover {path} {label}\n")

    verdicts = []
    if line_figure < LINE_TARGET:
        verdicts.append(f"lines {line_figure:.1f}% below {LINE_TARGET:.0f}%")
    if branch_figure < BRANCH_TARGET:
        verdicts.append(f"branches {branch_figure:.1f}% below {BRANCH_TARGET:.0f}%")
    if missed:
        verdicts.append(f"{len(missed)} cover points not hit")
    if design_missed:
        verdicts.append(f"{len(design_missed)} design cover points not hit")
    if known_missed:
        print(f"coverage: {len(known_missed)} known misses of cover points")
    if arguments.runs_without_data:
        verdicts.append(f"{arguments.runs_without_data} runs without data")
    if verdicts:
        print(f"coverage: 0 passed, 1 failed ({', '.join(verdicts)})")
        sys.exit(1)
    print("coverage: 1 passed, 0 failed")


if __name__ == "__main__":
    main()
