# Flow report readers

import re
import sys
from pathlib import Path

PLATFORM = "asap7"
MACRO_PREFIXES = ("fakeram", "fakeregfile")


# Name a failure after the script that runs
def fail(message):
    print(f"{Path(sys.argv[0]).stem}: FAILED: {message}")
    sys.exit(1)


def read_lines(path):
    if not path.is_file():
        fail(f"missing report {path}")
    return path.read_text().splitlines()


# Read cells, area and macros from the Yosys statistics. A flat netlist has
# one module. A hierarchical one has a section per module, each instantiated
# once because the slang front end names every instance's module apart, and a
# summary of the whole design.
STAT_SKIPPED = (
    r"^Found gzip magic in file `\S+', decompressing using zlib\.$",
    r"^\d+\. Printing statistics\.$",
    r"^\+-+Local Count, excluding submodules\.$",
    r"^\|\s+\+-Local Area, excluding submodules\.$",
    r"^\+-+Count including submodules\.$",
    r"^\|\s+\+-Area including submodules\.$",
    r"^\|\s+\|$",
    r"^\|$",
    r"^(\d+|-)\s+-\s+[a-z ]+$",
    r"^of which used for sequential elements: [\d.]+ \([\d.]+%\)$",
    r"^\d+\s+\S+\s+submodules$",
    r"^\d+\s+\S+\s+au_\S+\$\S+$",
)


def read_stat(path):
    cells = None
    area = None
    local_cells = 0
    local_area = 0.0
    types = {}
    summary_types = {}
    sections = 0
    summary = False
    summary_headers = 0
    for line in read_lines(path):
        text = line.strip()
        if not text:
            continue
        match = re.match(r"^=== (\S+(?: \S+)?) ===$", text)
        if match:
            summary = match.group(1) == "design hierarchy"
            sections += 0 if summary else 1
            continue
        # The summary first lists every module with its count and area
        # including submodules, then the totals under a second header
        if summary and re.match(r"^\+-+Count including submodules\.$", text):
            summary_headers += 1
            continue
        if summary and summary_headers < 2 and re.match(r"^\d+\s+\S+\s+\S+$", text):
            continue
        if any(re.match(pattern, text) for pattern in STAT_SKIPPED):
            continue
        # A black box of a split run has no area
        match = re.match(r"^Area for cell type \\(\S+) is unknown!$", text)
        if match and match.group(1).startswith("au_"):
            continue
        match = re.match(r"^(\d+)\s+\S+\s+cells$", text)
        if match:
            if summary:
                cells = int(match.group(1))
            else:
                local_cells += int(match.group(1))
            continue
        match = re.match(r"^Chip area for (top )?module '\\?\S+': ([\d.]+)$", text)
        if match:
            if summary or match.group(1):
                area = float(match.group(2))
            else:
                local_area += float(match.group(2))
            continue
        match = re.match(r"^(\d+)\s+\S+\s+(\S+)$", text)
        if match:
            table = summary_types if summary else types
            table[match.group(2)] = table.get(match.group(2), 0) + int(match.group(1))
            continue
        fail(f"unparsed line in {path}: {line}")
    if sections == 1 and cells is None:
        cells = local_cells
        area = local_area if area is None else area
    elif summary_types:
        if sum(types.values()) != sum(summary_types.values()):
            fail(f"module sections in {path} do not add up to the design summary")
        types = summary_types
    if sections < 1 or cells is None or area is None:
        fail(f"no cells and area for the top in {path}")
    if sum(types.values()) != cells or local_cells != cells:
        fail(f"cell types in {path} do not add up to {cells}")
    macros = {name: count for name, count in types.items() if name.startswith(MACRO_PREFIXES)}
    boxes = {name: count for name, count in types.items() if name.startswith("au_")}
    return cells - sum(boxes.values()), area, macros, boxes
