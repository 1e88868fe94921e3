#!/usr/bin/env python3
# Synthesis and timing summary

import re
import sys
from pathlib import Path

from report_common import PLATFORM, fail, read_lines, read_stat

NICKNAME = "aurochs_dcoh"


# Map every module instance path to its module, from the module names that
# the slang front end gives (module$top.path)
def read_hierarchy(path):
    if not path.is_file():
        fail(f"missing netlist {path}")
    modules = {}
    with path.open() as rtlil:
        for line in rtlil:
            if not line.startswith("module \\au_"):
                continue
            name = line.split()[1][1:]
            if "$" in name:
                module, instance = name.split("$", 1)
                modules[instance.split(".", 1)[1]] = module
            else:
                modules[""] = name
    if "" not in modules:
        fail(f"no top module in {path}")
    return modules


# Name the unit and the innermost module of an endpoint
def locate(endpoint, modules):
    if "/" not in endpoint:
        return "ports", "ports"
    instance = endpoint.rsplit("/", 1)[0].replace("\\", "").replace("/", ".")
    parts = instance.split(".")
    unit = modules[""]
    inner = modules[""]
    for count in range(1, len(parts)):
        prefix = ".".join(parts[:count])
        if prefix in modules:
            if unit == modules[""]:
                unit = modules[prefix]
            inner = modules[prefix]
    return unit, inner


# Read start point, end point and slack of every endpoint. A point is a pin
# or port followed by its cell, or by input or output for a port.
def read_paths(path):
    paths = []
    header = False
    for line in read_lines(path):
        text = line.strip()
        if not text or set(text) <= {"-"}:
            continue
        if re.match(r"^Startpoint\s+Endpoint\s+Slack$", text):
            header = True
            continue
        match = re.match(r"^(\S+) \(([^)]*)\)\s+(\S+) \(([^)]*)\)\s+(-?[\d.]+)$", text)
        if not match or not header:
            fail(f"unparsed line in {path}: {line}")
        start, _, end, _, slack = match.groups()
        paths.append((start, end, float(slack)))
    if not paths:
        fail(f"no paths in {path}")
    return paths


# Add up the split modules of a whole-block run. Each module's netlist holds
# the modules split out below it as black boxes, and the list of the split
# gives how many instances each module has in the block.
def read_split(work, elaborated, build):
    manifest = work / "results" / PLATFORM / NICKNAME / elaborated / "split.txt"
    counts = {}
    figures = {}
    for line in read_lines(manifest):
        fields = line.split()
        if len(fields) < 2 or not fields[1].isdigit():
            fail(f"unparsed line in {manifest}: {line}")
        module, count, boxes = fields[0], int(fields[1]), fields[2:]
        counts[module] = count
        stat = work / "reports" / PLATFORM / NICKNAME / f"{build}_split_{module}" / "synth_stat.txt"
        cells, area, macros, found = read_stat(stat)
        if set(found) != set(boxes):
            fail(f"black boxes of {module} in {stat} are {sorted(found)}, expected {boxes}")
        figures[module] = (cells, area, macros, found)

    # Add every module's black boxes to it, the deepest first
    totals = {}

    def total(module):
        if module not in totals:
            cells, area, macros, found = figures[module]
            macros = dict(macros)
            for box, count in found.items():
                if box not in figures:
                    fail(f"black box {box} of {module} was not synthesized")
                box_cells, box_area, box_macros = total(box)
                cells += count * box_cells
                area += count * box_area
                for name, number in box_macros.items():
                    macros[name] = macros.get(name, 0) + count * number
            totals[module] = (cells, area, macros)
        return totals[module]

    if "au_dcoh" not in figures:
        fail(f"no au_dcoh in {manifest}")
    for module in figures:
        total(module)
    return totals, counts


def print_figures(label, cells, area, macros):
    macro_count = sum(macros.values())
    macro_text = ", ".join(f"{name} x {macros[name]}" for name in sorted(macros)) or "none"
    print(f"{label}: {cells} cells (of which {macro_count} macros), {area:.1f} um2, "
          f"macros {macro_text}")


def main():
    if len(sys.argv) not in (3, 4):
        print("usage: report.py WORK_HOME VARIANT [ELABORATED_VARIANT]")
        sys.exit(2)
    work = Path(sys.argv[1])
    variant = sys.argv[2]
    reports = work / "reports" / PLATFORM / NICKNAME / variant
    results = work / "results" / PLATFORM / NICKNAME / variant
    print(f"report: {variant}")

    # A whole-block run reads the hierarchy from the one elaboration and adds
    # up the split modules. Other runs read their own netlist.
    if len(sys.argv) == 4:
        elaborated = sys.argv[3]
        totals, counts = read_split(work, elaborated, variant)
        cells, area, macros = totals["au_dcoh"]
        modules = read_hierarchy(work / "results" / PLATFORM / NICKNAME / elaborated /
                                 "1_1_yosys_canonicalize.rtlil")
    else:
        totals, counts = {}, {}
        cells, area, macros, boxes = read_stat(reports / "synth_stat.txt")
        if boxes:
            fail(f"black boxes in a single netlist: {sorted(boxes)}")
        modules = read_hierarchy(results / "1_1_yosys_canonicalize.rtlil")
    paths = read_paths(reports / "au_paths.rpt")
    register_paths = read_paths(reports / "au_register_paths.rpt")
    read_lines(reports / "au_unit_paths.rpt")

    # Totals
    macro_count = sum(macros.values())
    print(f"cells: {cells} (of which {macro_count} macros)")
    print(f"area: {area:.1f} um2")
    for name in sorted(macros):
        print(f"macro: {name} x {macros[name]}")

    # Group the endpoints by unit, once for all paths and once for the
    # paths between registers
    units = {}
    for kind, kind_paths in (("all", paths), ("registers", register_paths)):
        for start, end, slack in kind_paths:
            unit, inner = locate(end, modules)
            entry = units.setdefault(unit, {})
            group = entry.setdefault(kind, {"count": 0, "failing": 0, "worst": None})
            group["count"] += 1
            if slack < 0:
                group["failing"] += 1
            if group["worst"] is None or slack < group["worst"][2]:
                group["worst"] = (start, end, slack, inner)

    for kind, kind_paths, label in (("all", paths, "worst slack"),
                                    ("registers", register_paths,
                                     "worst slack between registers")):
        worst = min(path[2] for path in kind_paths)
        failing = sum(1 for path in kind_paths if path[2] < 0)
        print(f"{label}: {worst:.1f} ps, {failing} of {len(kind_paths)} endpoints failing")

    # Print each unit, worst first
    # Print the split modules, each with the modules below it
    for module in sorted(totals):
        if module == "au_dcoh":
            continue
        instances = counts[module]
        label = f"module {module}" + (f" (one of {instances})" if instances > 1 else "")
        print_figures(label, *totals[module])

    for unit in sorted(units, key=lambda name: units[name]["all"]["worst"][2]):
        for kind, label in (("all", "all paths"), ("registers", "between registers")):
            if kind not in units[unit]:
                continue
            group = units[unit][kind]
            start, end, slack, inner = group["worst"]
            print(f"unit {unit}, {label}: {group['count']} endpoints, {group['failing']} failing, "
                  f"worst {slack:.1f} ps")
            print(f"  {start} -> {end} ({inner})")
    print(f"report: full paths in {reports}")


if __name__ == "__main__":
    main()
