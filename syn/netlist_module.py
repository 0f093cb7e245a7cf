#!/usr/bin/env python3
"""Take one module of a hierarchical netlist, with the modules below it, for a check alone.

The modules named as boxes are left out, so that the checker reads them as
black boxes from the reference's list of boxes. Where that list names a box by
its parameters (NAME__HASH) and not by its plain name, the instances of NAME
are given that name.
"""

import argparse
import re
import sys

MODULE = re.compile(r'^[ \t]*module[ \t]+(\\\S+|\w+)\b.*?^[ \t]*endmodule\b[^\n]*\n?', re.MULTILINE | re.DOTALL)
STATEMENT = re.compile(r'^[ \t]*(\\\S+|[A-Za-z_][\w$]*)[ \t]+(\\\S+|[A-Za-z_][\w$]*)\s*\(', re.MULTILINE)
BOX_NAME = re.compile(r'^[ \t]*module[ \t]+(\\\S+|\w+)', re.MULTILINE)


def modules_of(text):
    found = {}
    for match in MODULE.finditer(text):
        name = match.group(1).lstrip("\\")
        if name in found:
            sys.exit(f"netlist_module: module {name} is defined twice")
        found[name] = match.group(0)
    return found


def children(body, defined):
    """Names of defined modules that a module's body instantiates."""
    inner = body.split("\n", 1)[1] if "\n" in body else ""
    return {match.group(1).lstrip("\\") for match in STATEMENT.finditer(inner)
            if match.group(1).lstrip("\\") in defined}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--output", required=True)
    parser.add_argument("--boxes", nargs="*", default=[], help="modules left out as black boxes")
    parser.add_argument("--box-list", help="the reference's list of black boxes")
    options = parser.parse_args()

    with open(options.netlist, encoding="utf-8") as handle:
        defined = modules_of(handle.read())
    if options.top not in defined:
        sys.exit(f"netlist_module: no module {options.top} in {options.netlist}")
    boxes = set(options.boxes)

    # The top and every module below it, down to the boxes
    kept = []
    used_boxes = set()
    pending = [options.top]
    while pending:
        name = pending.pop()
        if name in kept:
            continue
        kept.append(name)
        for child in sorted(children(defined[name], defined)):
            if child in boxes:
                used_boxes.add(child)
            elif child not in kept:
                pending.append(child)

    # Box names of the reference
    renames = {}
    if options.box_list:
        with open(options.box_list, encoding="utf-8") as handle:
            listed = {name.lstrip("\\") for name in BOX_NAME.findall(handle.read())}
        for box in sorted(used_boxes):
            if box in listed:
                continue
            variants = [name for name in listed if name.startswith(box + "__")]
            if len(variants) != 1:
                sys.exit(f"netlist_module: the box {box} is listed as {variants or 'nothing'}")
            renames[box] = variants[0]

    pieces = []
    for name in reversed(kept):
        body = defined[name]
        for box, new in renames.items():
            body = re.sub(r'^([ \t]*)\\?' + re.escape(box) + r'([ \t]+)', r'\g<1>' + new + r'\g<2>',
                          body, flags=re.MULTILINE)
        pieces.append(body if body.endswith("\n") else body + "\n")
    with open(options.output, "w", encoding="utf-8") as handle:
        handle.write("".join(pieces))
    dropped = len(defined) - len(kept)
    print(f"netlist_module: {options.top} with {len(kept) - 1} modules below it, "
          f"{len(used_boxes)} boxes ({', '.join(f'{a} as {b}' for a, b in renames.items()) or 'names as given'}), "
          f"{dropped} other modules left out")
    missing = boxes - used_boxes - {b for b in boxes if b not in defined}
    if missing:
        print(f"netlist_module: boxes not instantiated below {options.top}: {' '.join(sorted(missing))}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
