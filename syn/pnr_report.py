#!/usr/bin/env python3
import argparse
import json
import os
import sys

STA_KEYS = [
    ("port_delays_checked", "Ports with both delays"),
    ("setup_slack_slow_ps", "Setup slack, slow corner (ps)"),
    ("setup_tns_slow_ps", "Setup TNS, slow corner (ps)"),
    ("setup_slack_fast_ps", "Setup slack, fast corner (ps)"),
    ("hold_slack_slow_ps", "Hold slack, slow corner (ps)"),
    ("hold_slack_fast_ps", "Hold slack, fast corner (ps)"),
    ("hold_tns_fast_ps", "Hold TNS, fast corner (ps)"),
]

METRICS = {
    "5_1_grt": ["globalroute__design__nets"],
    "5_2_route": ["detailedroute__route__net", "detailedroute__route__net__special",
                  "detailedroute__route__drc_errors"],
    "6_report": ["finish__design__instance__count__stdcell", "finish__design__instance__area__stdcell",
                 "finish__design__instance__count__macros",
                 "finish__design__instance__utilization", "finish__design__core__area",
                 "finish__timing__drv__hold_violation_count",
                 "finish__design__instance__count__class:timing_repair_buffer"],
}


def read_metrics(log_dir, errors):
    values = {}
    for step, keys in METRICS.items():
        path = os.path.join(log_dir, f"{step}.json")
        try:
            with open(path, encoding="utf-8") as handle:
                data = json.load(handle)
        except (OSError, ValueError) as error:
            errors.append(f"{path}: {error}")
            continue
        for key in keys:
            if key not in data:
                errors.append(f"{path}: no {key}")
            else:
                values[key] = data[key]
    return values


def read_sta(path, errors):
    values = {}
    try:
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.split()
                if len(words) == 2:
                    values[words[0]] = words[1]
    except OSError as error:
        errors.append(f"{path}: {error.strerror}")
        return values
    for key, _ in STA_KEYS:
        try:
            values[key] = float(values[key])
        except (KeyError, ValueError):
            errors.append(f"{path}: no number for {key}")
    return values


def expand(folder, checks):
    """A module proved once a set of parameters lists its checks in checks.txt."""
    expanded = []
    for check in checks:
        try:
            with open(os.path.join(folder, check, "checks.txt"), encoding="utf-8") as handle:
                inner = handle.read().split()
        except OSError:
            inner = None
        expanded += [f"{check}/{name}" for name in inner] if inner else [check]
    return expanded


def read_equivalence(folder, checks, errors):
    """Exit code and time of each check, from its folder below the given one."""
    results = {}
    for check in expand(folder, checks):
        path = os.path.join(folder, check, "check", "exit_code")
        try:
            with open(path, encoding="utf-8") as handle:
                code = int(handle.read().strip())
        except (OSError, ValueError):
            code = None
        seconds = None
        try:
            with open(os.path.join(folder, check, "summary.txt"), encoding="utf-8") as handle:
                for line in handle:
                    words = line.split()
                    if len(words) == 2 and words[0] == "seconds":
                        seconds = int(words[1])
        except (OSError, ValueError):
            pass
        results[check] = (code, seconds)
    return results


def main():
    parser = argparse.ArgumentParser(description="Layout sign-off report")
    parser.add_argument("--logs", required=True, help="folder of the flow's step metrics")
    parser.add_argument("--sta", required=True, help="summary of routed timing")
    parser.add_argument("--equivalence", required=True, help="folder with a folder for each check")
    parser.add_argument("--checks", required=True, help="the checks, parted by spaces")
    parser.add_argument("--output", required=True, help="report to write")
    parser.add_argument("--macros", type=int, default=4, help="SRAM macros the design holds")
    args = parser.parse_args()

    errors = []
    metrics = read_metrics(args.logs, errors)
    sta = read_sta(args.sta, errors)
    equivalence = read_equivalence(args.equivalence, args.checks.split(), errors)
    if errors:
        for error in errors:
            print(f"pnr_report: {error}", file=sys.stderr)
        return 1

    nets = metrics["globalroute__design__nets"]
    routed = metrics["detailedroute__route__net"] + metrics["detailedroute__route__net__special"]
    drc = metrics["detailedroute__route__drc_errors"]
    checks = [
        ("Every net routed", f"{routed} of {nets}", routed == nets),
        ("Router DRC violations", drc, drc == 0),
        ("SRAM macros", metrics["finish__design__instance__count__macros"],
         metrics["finish__design__instance__count__macros"] == args.macros),
    ]
    for key, label in STA_KEYS:
        if "tns" in key or key == "port_delays_checked":
            continue
        checks.append((label, f"{sta[key]:.1f}", sta[key] >= 0))
    verdicts = {0: "equivalent", 1: "not equivalent", 2: "no answer"}
    for check, (code, seconds) in equivalence.items():
        verdict = verdicts.get(code, "not run" if code is None else "not checked")
        took = f", {seconds} s" if seconds is not None else ""
        checks.append((f"Equivalence of {check} to the RTL", f"{verdict} (exit {code}{took})", code == 0))

    lines = ["Layout sign-off", ""]
    rows = [(label, value, "pass" if ok else "FAIL") for label, value, ok in checks]
    rows += [
        ("Ports with both delays", f"{sta['port_delays_checked']:.0f}", ""),
        ("Standard cells", metrics["finish__design__instance__count__stdcell"], ""),
        ("Timing repair buffers", metrics["finish__design__instance__count__class:timing_repair_buffer"], ""),
        ("Cell area (um2)", f"{metrics['finish__design__instance__area__stdcell']:.1f}", ""),
        ("Core area (um2)", f"{metrics['finish__design__core__area']:.1f}", ""),
        ("Utilization", f"{metrics['finish__design__instance__utilization']:.3f}", ""),
        ("Hold violations after repair", metrics["finish__timing__drv__hold_violation_count"], ""),
        ("Setup TNS, slow corner (ps)", f"{sta['setup_tns_slow_ps']:.1f}", ""),
        ("Hold TNS, fast corner (ps)", f"{sta['hold_tns_fast_ps']:.1f}", ""),
    ]
    widths = [max(len(str(row[column])) for row in rows) for column in range(3)]
    for row in rows:
        lines.append("  ".join(str(cell).ljust(width) for cell, width in zip(row, widths)).rstrip())

    text = "\n".join(lines) + "\n"
    with open(args.output, "w", encoding="utf-8") as handle:
        handle.write(text)
    print(text, end="")
    return 0 if all(ok for _, _, ok in checks) else 1


if __name__ == "__main__":
    sys.exit(main())
