#!/usr/bin/env python3
"""Take one module of a hierarchical netlist, with the modules below it, for a check alone.

The modules named as boxes, and their variants (NAME__HASH, NAME$1), are left
out, so that the checker reads them as black boxes from the reference's list
of boxes. Each instance of a box takes the box name that the reference gives
the instance of the same path, which names a box by its parameters
(NAME__HASH) where it has any.
"""

import argparse
import re
import sys

MODULE = re.compile(r'^[ \t]*module[ \t]+(\\\S+|[A-Za-z_][\w$]*).*?^[ \t]*endmodule\b[^\n]*\n?',
                    re.MULTILINE | re.DOTALL)
STATEMENT = re.compile(r'^[ \t]*(\\\S+|[A-Za-z_][\w$]*)[ \t]+(\\\S+|[A-Za-z_][\w$]*)\s*\(', re.MULTILINE)
HEADER = re.compile(r'^([ \t]*module[ \t]+)(\\\S+|[A-Za-z_][\w$]*)')


def plain(name):
    return name.replace("\\", "")


def modules_of(text):
    found = {}
    for match in MODULE.finditer(text):
        name = plain(match.group(1))
        if name in found:
            sys.exit(f"netlist_module: module {name} is defined twice")
        found[name] = match.group(0)
    return found


def statements(body):
    """Module and instance of each statement after the header, with the span of the module's name."""
    start = body.index("\n") + 1 if "\n" in body else len(body)
    for match in STATEMENT.finditer(body, start):
        yield plain(match.group(1)), plain(match.group(2)), match.span(1)


def instances(body):
    return [(kind, instance) for kind, instance, _ in statements(body)]


def is_variant(name, module):
    return name == module or name.startswith(module + "__") or name.startswith(module + "$")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--top", required=True, help="the checked module, as the reference names it")
    parser.add_argument("--module", help="the module of the netlist to take, if not the top")
    parser.add_argument("--output", required=True)
    parser.add_argument("--boxes", nargs="*", default=[], help="modules left out as black boxes")
    parser.add_argument("--reference", help="the reference, whose box instances give the names")
    options = parser.parse_args()

    with open(options.netlist, encoding="utf-8") as handle:
        defined = modules_of(handle.read())
    source = options.module or options.top
    if source not in defined:
        sys.exit(f"netlist_module: no module {source} in {options.netlist}")

    def box_of(kind):
        return next((box for box in options.boxes if is_variant(kind, box)), None)

    # The top and every module below it, down to the boxes, with the paths of their instances
    kept = []
    paths = {source: [""]}
    boxed = []
    pending = [source]
    while pending:
        name = pending.pop(0)
        if name in kept:
            continue
        kept.append(name)
        for kind, instance, _ in statements(defined[name]):
            if kind not in defined and not box_of(kind):
                continue
            inner = [f"{path}.{instance}" if path else instance for path in paths[name]]
            if box_of(kind):
                boxed += [(path, kind) for path in inner]
            else:
                paths.setdefault(kind, []).extend(inner)
                pending.append(kind)

    # Every module of this netlist is one that synthesis kept, so one found
    # below the checked module and not boxed means that the lists of parts
    # miss it. Its rebuilt cones would be compared inside the parent, where
    # the checker found no answer before, so the check stops here instead.
    unboxed = sorted(set(kept[1:]))
    if unboxed:
        sys.exit(f"netlist_module: kept modules below {source} that are not boxes: {' '.join(unboxed)}")

    # Box names of the reference, by the path of each instance
    names = {}
    if options.reference:
        with open(options.reference, encoding="utf-8") as handle:
            reference = modules_of(handle.read())
        if options.top not in reference:
            sys.exit(f"netlist_module: no module {options.top} in {options.reference}")
        names = {instance: kind for kind, instance in instances(reference[options.top])}
    renames = {}
    for path, kind in boxed:
        new = names.get(path, kind) if options.reference else kind
        if options.reference and path not in names:
            sys.exit(f"netlist_module: the reference has no box at {path}")
        if not is_variant(new, box_of(kind)):
            sys.exit(f"netlist_module: {path} is {kind} here and {new} in the reference")
        renames[path] = new

    pieces = []
    for name in reversed(kept):
        body = defined[name]
        edits = []
        for kind, instance, span in statements(body):
            if box_of(kind):
                news = {renames[f"{path}.{instance}" if path else instance] for path in paths[name]}
                if len(news) != 1:
                    sys.exit(f"netlist_module: {name}.{instance} stands for the boxes {' '.join(sorted(news))}")
                edits.append((span, news.pop()))
        for (begin, end), new in reversed(edits):
            body = body[:begin] + new + body[end:]
        if name == source and source != options.top:
            body = HEADER.sub(lambda match: match.group(1) + options.top, body, count=1)
        pieces.append(body if body.endswith("\n") else body + "\n")
    with open(options.output, "w", encoding="utf-8") as handle:
        handle.write("".join(pieces))

    used = sorted({new for new in renames.values()})
    dropped = len(defined) - len(kept)
    print(f"netlist_module: {options.top}{f' from {source}' if source != options.top else ''} "
          f"with {len(kept) - 1} modules below it, {len(boxed)} box instances of {len(used)} boxes "
          f"({' '.join(used) or 'none'}), {dropped} other modules left out")
    missing = [box for box in options.boxes
               if any(is_variant(name, box) for name in defined)
               and not any(is_variant(kind, box) for _, kind in boxed)]
    if missing:
        print(f"netlist_module: boxes not instantiated below {source}: {' '.join(missing)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
