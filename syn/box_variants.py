#!/usr/bin/env python3
"""List the checks of a module that is proved once for each set of its parameters.

The sets come from a reference of the whole design with the module boxed, one
box name for each set. Without a netlist there is one check a set. With the
netlist of the layout, each instance is found there by its path, and every
module of that netlist that an instance of the set uses is a check of its own.
"""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from netlist_module import instances, is_variant, modules_of  # noqa: E402


def read_sets(path):
    sets = {}
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if words:
                sets[words[0]] = words[1:]
    return sets


def walk(defined, name, path, found):
    """Path and module of every instance below a module, through defined modules."""
    for kind, instance in instances(defined[name]):
        if kind in defined:
            inner = f"{path}.{instance}" if path else instance
            found.append((inner, kind))
            walk(defined, kind, inner, found)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--module", required=True, help="the module checked by parameters")
    parser.add_argument("--sets", required=True, help="box name and parameters, one set a line")
    parser.add_argument("--reference", required=True, help="flat reference of the design with the module boxed")
    parser.add_argument("--netlist", help="netlist of the layout, with modules")
    parser.add_argument("--top", default="ag_top")
    parser.add_argument("--output", required=True)
    options = parser.parse_args()

    sets = read_sets(options.sets)
    with open(options.reference, encoding="utf-8") as handle:
        reference = modules_of(handle.read())
    if options.top not in reference:
        sys.exit(f"box_variants: no module {options.top} in {options.reference}")
    box_of = {instance: kind for kind, instance in instances(reference[options.top]) if kind in sets}

    # One check a set, or one a module of the netlist
    checks = {}
    if not options.netlist:
        for box in sets:
            checks[box] = (box, "-", [path for path, kind in box_of.items() if kind == box])
    else:
        with open(options.netlist, encoding="utf-8") as handle:
            defined = modules_of(handle.read())
        found = []
        walk(defined, options.top, "", found)
        placed = [(path, kind) for path, kind in found if is_variant(kind, options.module)]
        for path, kind in placed:
            if path not in box_of:
                sys.exit(f"box_variants: {path} ({kind}) is not a box of the reference")
            box = box_of[path]
            folder = kind.replace("$", "_")
            if folder in checks and checks[folder][0] != box:
                sys.exit(f"box_variants: {kind} stands for {checks[folder][0]} and {box}")
            checks.setdefault(folder, (box, kind, []))[2].append(path)
        missing = sorted(set(box_of) - {path for path, _ in placed})
        if missing:
            sys.exit(f"box_variants: not in the netlist: {' '.join(missing)}")

    # Folder, box, module of the netlist, parameters, instances
    lines = []
    for folder, (box, module, paths) in sorted(checks.items(), key=lambda item: (item[1][0], item[0])):
        parameters = ",".join(sets[box]) or "-"
        lines.append(f"{folder} {box} {module} {parameters} {' '.join(sorted(paths)) or '-'}")
    with open(options.output, "w", encoding="utf-8") as handle:
        handle.write("\n".join(lines) + "\n")
    print(f"box_variants: {options.module}, {len(sets)} sets, {len(box_of)} instances, {len(checks)} checks")
    return 0


if __name__ == "__main__":
    sys.exit(main())
