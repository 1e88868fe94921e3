#!/usr/bin/env python3
# Split the elaborated block into separately synthesized modules

import re
import sys
from pathlib import Path

TOP = "au_dcoh"


def fail(message):
    print(f"split: FAILED: {message}")
    sys.exit(1)


# Read the modules of an RTLIL file. Each entry keeps the module's attribute
# lines and its body up to the closing end.
def read_modules(path):
    modules = {}
    header = []
    attributes = []
    current = None
    for line in path.read_text().splitlines():
        if current is not None:
            current["lines"].append(line)
            if line == "end":
                current = None
            continue
        if line.startswith("attribute "):
            attributes.append(line)
        elif line.startswith("module "):
            name = line.split()[1]
            current = {"attributes": attributes, "lines": [line]}
            modules[name] = current
            attributes = []
        elif line.startswith("autoidx ") or line.startswith("#") or not line.strip():
            header.append(line)
        else:
            fail(f"unparsed line in {path}: {line}")
    if current is not None or attributes:
        fail(f"{path} ends inside a module")
    return header, modules


# Return the module types of the cells of a module
def cell_types(module):
    types = []
    for line in module["lines"]:
        match = re.match(r"^  cell (\S+) \S+$", line)
        if match:
            types.append(match.group(1))
    return types


# Give the source module name and instance path of a slang module name
def base_name(name):
    text = name.lstrip("\\")
    if "$" in text and text.startswith("au_"):
        module, instance = text.split("$", 1)
        return module, instance
    return text, text


# Return the lines of a module and the modules below it, sorted, with the
# instance path and the numbers of generated names taken out, so that two
# instances of the same module with the same parameters compare equal
def subtree_text(modules, name):
    path = name.lstrip("\\").split("$", 1)[1]
    lines = []
    stack = [name]
    seen = set()
    while stack:
        current = stack.pop()
        if current in seen:
            continue
        seen.add(current)
        for line in modules[current]["lines"]:
            line = line.replace(path, "PATH")
            lines.append(re.sub(r"\$\d+", "$N", line))
        stack.extend(cell_type for cell_type in cell_types(modules[current])
                     if cell_type in modules)
    return sorted(lines)


# Reduce a module to its ports, as a black box
def black_box(name, module):
    lines = ["attribute \\blackbox 1", f"module {name}"]
    for line in module["lines"][1:]:
        tokens = line.split()
        if line.startswith("  wire ") and set(tokens) & {"input", "output", "inout"}:
            lines.append(line)
    lines.append("end")
    return lines


def main():
    if len(sys.argv) not in (5, 6):
        print("usage: split.py ELABORATED_RTLIL MODULES OUTPUT_PATTERN MANIFEST [KEPT_MODULES]")
        sys.exit(2)
    elaborated = Path(sys.argv[1])
    split_bases = sys.argv[2].split()
    pattern = sys.argv[3]
    manifest_path = Path(sys.argv[4])
    kept_bases = sys.argv[5].split() if len(sys.argv) == 6 else []
    unknown = set(kept_bases) - set(split_bases)
    if unknown:
        fail(f"modules to keep apart are not in the split list: {' '.join(sorted(unknown))}")
    if "%" not in pattern:
        fail("the output pattern needs a % for the module name")
    print(f"split: reading {elaborated}")
    header, modules = read_modules(elaborated)
    top = f"\\{TOP}"
    if top not in modules:
        fail(f"no module {TOP} in {elaborated}")

    # Check that the split modules are exactly the units of the top, and
    # modules below them
    units = set()
    for cell_type in cell_types(modules[top]):
        base, _ = base_name(cell_type)
        if base.startswith("au_"):
            units.add(base)
    missing = units - set(split_bases)
    if missing:
        fail(f"units of {TOP} not in the split list: {' '.join(sorted(missing))}")
    instances = {base: [] for base in split_bases}
    for name in modules:
        base, instance = base_name(name)
        if base in instances and instance != base:
            instances[base].append(name)
    for base, names in instances.items():
        if not names:
            fail(f"no instance of {base} in {elaborated}")

    # Let every instance of a split module use the module of its first
    # instance, under the source module name
    rename = {}
    representative = {}
    for base, names in instances.items():
        names.sort()
        representative[base] = names[0]
        for name in names:
            rename[name] = f"\\{base}"
    for base, names in instances.items():
        body = subtree_text(modules, names[0])
        differing = [name for name in names[1:] if subtree_text(modules, name) != body]
        note = ""
        if differing:
            note = f", {len(differing)} of them differ from it beyond generated names"
        print(f"split: {base}: {len(names)} instances, netlist of "
              f"{base_name(names[0])[1]}{note}")

    def renamed(module, name):
        lines = []
        for line in module["lines"]:
            match = re.match(r"^  cell (\S+) (\S+)$", line)
            if match and match.group(1) in rename:
                line = f"  cell {rename[match.group(1)]} {match.group(2)}"
            lines.append(line)
        lines[0] = f"module {name}"
        return module["attributes"] + lines

    library = [name for name, module in modules.items()
               if "attribute \\liberty_cell 1" in module["attributes"]]

    # Write each split module with the split modules below it as black boxes
    manifest = []
    for base in [TOP] + split_bases:
        source = top if base == TOP else representative[base]
        output = Path(pattern.replace("%", base))
        output.parent.mkdir(parents=True, exist_ok=True)
        lines = list(header)
        # Keep the cells of the libraries, which the flow reads with the
        # design and which give the mapped cells their pin directions
        for name in library:
            lines.extend(modules[name]["attributes"] + modules[name]["lines"])
        seen = set()
        stack = [source]
        kept = []
        while stack:
            name = stack.pop()
            if name in seen:
                continue
            seen.add(name)
            module = modules[name]
            if name in library or (name != source and name in rename):
                continue
            # Mark the modules below a kept module, so that the flow maps
            # each one with its own ABC run instead of flattening them
            attributes = []
            if base in kept_bases and name != source:
                attributes = ["attribute \\keep_hierarchy 1"]
                kept.append(name.lstrip("\\"))
            lines.extend(attributes + renamed(module, f"\\{base}" if name == source else name))
            for cell_type in cell_types(module):
                if cell_type in modules:
                    stack.append(cell_type)
        boxes = sorted({rename[name] for name in seen if name != source and name in rename})
        for box in boxes:
            box_base = box.lstrip("\\")
            lines.extend(black_box(box, modules[representative[box_base]]))
        output.write_text("\n".join(lines) + "\n")
        count = 1 if base == TOP else len(instances[base])
        manifest.append(f"{base} {count} {' '.join(name.lstrip(chr(92)) for name in boxes)}")
        print(f"split: wrote {output}, black boxes: {' '.join(boxes) or 'none'}")
        if kept:
            print(f"split: {base} keeps {len(kept)} modules apart: {' '.join(sorted(kept))}")

    # List each module, its instances in the block and its black boxes
    manifest_path.parent.mkdir(parents=True, exist_ok=True)
    manifest_path.write_text("\n".join(line.rstrip() for line in manifest) + "\n")
    print(f"split: wrote {manifest_path}")


if __name__ == "__main__":
    main()
