#!/usr/bin/env python3
import argparse
import sys
from collections import OrderedDict

SYNTH_KEYS = [
    ("cells", "Cells"),
    ("registers", "Registers"),
    ("area", "Area (um2)"),
    ("setup_slack_estimate_ps", "Setup slack, layout estimate (ps)"),
    ("setup_slack_ideal_ps", "Setup slack, ideal clock (ps)"),
    ("setup_tns_ideal_ps", "Setup TNS, ideal clock (ps)"),
]

STA_KEYS = [
    ("port_delays_checked", "Ports with both delays"),
    ("setup_slack_slow_ps", "Setup slack, slow corner, no wires (ps)"),
    ("setup_tns_slow_ps", "Setup TNS, slow corner (ps)"),
    ("hold_slack_fast_ps", "Hold slack, fast corner (ps)"),
    ("hold_tns_fast_ps", "Hold TNS, fast corner (ps)"),
]

PATH_KINDS = ("setup_path", "endpoint", "setup_path_slow", "hold_path_fast")


def read_summary(path, keys, errors):
    values = {}
    paths = {kind: [] for kind in PATH_KINDS}
    try:
        with open(path, encoding="utf-8") as handle:
            lines = handle.read().splitlines()
    except OSError as error:
        errors.append(f"{path}: {error.strerror}")
        return values, paths

    for line in lines:
        words = line.split()
        if not words:
            continue
        if words[0] in paths:
            if len(words) != 4:
                errors.append(f"{path}: malformed path line: {line}")
                continue
            paths[words[0]].append((float(words[1]), words[2], words[3]))
        else:
            values[words[0]] = words[1] if len(words) > 1 else ""

    for key, _ in keys:
        if key not in values:
            errors.append(f"{path}: no {key}")
            continue
        try:
            float(values[key])
        except ValueError:
            errors.append(f"{path}: {key} is not a number: {values[key]!r}")
    return values, paths


def unit_of(name):
    """Top-level instance of a flattened register or pin name; ports belong to the top."""
    return name.split(".", 1)[0] if "." in name else "(ports)"


def table(headers, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(headers, *rows)]
    lines = ["  ".join(str(cell).ljust(width) for cell, width in zip(headers, widths)).rstrip()]
    lines.append("  ".join("-" * width for width in widths))
    for row in rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())
    return lines


def path_rows(paths, count):
    rows = []
    for slack, start, end in sorted(paths)[:count]:
        units = sorted({unit_of(start), unit_of(end)})
        rows.append((f"{slack:.1f}", ", ".join(units), start, end))
    return rows


def main():
    parser = argparse.ArgumentParser(description="Synthesis and corner timing report")
    parser.add_argument("--synth", required=True, help="summary of synthesis")
    parser.add_argument("--sta", required=True, help="summary of corner timing")
    parser.add_argument("--output", required=True, help="report to write")
    parser.add_argument("--paths", type=int, default=10, help="paths listed per table")
    parser.add_argument("--check", action="store_true",
                        help="fail on negative setup slack; hold is left to the layout")
    args = parser.parse_args()

    errors = []
    synth, synth_paths = read_summary(args.synth, SYNTH_KEYS, errors)
    sta, sta_paths = read_summary(args.sta, STA_KEYS, errors)
    for kind, source in (("setup_path", synth_paths), ("endpoint", synth_paths),
                         ("setup_path_slow", sta_paths), ("hold_path_fast", sta_paths)):
        if not source[kind]:
            errors.append(f"no {kind} lines")
    if errors:
        for error in errors:
            print(f"synth_report: {error}", file=sys.stderr)
        return 1

    out = ["Synthesis of the slow corner", ""]
    out += table(("Figure", "Value"), [(label, synth[key]) for key, label in SYNTH_KEYS])
    out += ["", "Timing of the netlist at both corners", ""]
    out += table(("Figure", "Value"), [(label, sta[key]) for key, label in STA_KEYS])

    out += ["", "Worst setup paths, synthesis timing", ""]
    out += table(("Slack", "Unit", "Start", "End"), path_rows(synth_paths["setup_path"], args.paths))

    worst = OrderedDict()
    count = {}
    for slack, start, end in sorted(synth_paths["endpoint"]):
        unit = unit_of(end)
        count[unit] = count.get(unit, 0) + (slack < 0)
        worst.setdefault(unit, (slack, start, end))
    rows = [(f"{slack:.1f}", unit, count[unit], start, end)
            for unit, (slack, start, end) in worst.items()]
    out += ["", "Worst setup endpoint of each unit, synthesis timing", ""]
    out += table(("Slack", "Unit", "Failing", "Start", "End"), rows)

    out += ["", "Worst setup paths, slow corner", ""]
    out += table(("Slack", "Unit", "Start", "End"), path_rows(sta_paths["setup_path_slow"], args.paths))
    out += ["", "Worst hold paths, fast corner", ""]
    out += table(("Slack", "Unit", "Start", "End"), path_rows(sta_paths["hold_path_fast"], args.paths))

    failing = [label for key, label in (("setup_slack_ideal_ps", "ideal clock"),
                                        ("setup_slack_slow_ps", "slow corner"))
               if float(synth.get(key, sta.get(key))) < 0]
    verdict = f"setup fails at the {' and the '.join(failing)}" if failing else "setup met"
    out += ["", f"Verdict: {verdict}"]

    text = "\n".join(out) + "\n"
    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, end="")
    return 1 if args.check and failing else 0


if __name__ == "__main__":
    sys.exit(main())
