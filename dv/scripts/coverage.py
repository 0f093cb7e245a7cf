#!/usr/bin/env python3
"""Line, branch and cover point coverage of the registered tests, measured by Verilator."""

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/scripts"))
import run_tests  # noqa: E402

TARGET = 90.0
COVER_FILE = "dv/tb/ag_coverage.sv"
CONFIG = ROOT / "dv/coverage/coverage.vlt"
TOP_BENCH = "dv/tb"

# Planned points that the pins cannot show, counted from the RTL's cover properties
PLANNED_PROPERTIES = [("rtl/tdet/ag_tdet.sv", "Second_C"), ("rtl/cbs/ag_cbs_seq_progress.sv", "CoverCutEnds")]

# Known-issue tests stop at their first $error and would leave no database
KNOWN_ARGS = ["+verilator+error+limit+100000"]


def tool(*args):
    proc = subprocess.run(["verilator_coverage", *map(str, args)], capture_output=True,
                          text=True)
    if proc.returncode != 0:
        sys.exit(f"coverage: FAIL, verilator_coverage {args[0]}: "
                 f"{(proc.stdout + proc.stderr).strip()[-400:]}")
    return proc.stdout


def run_benches(options, build, tests, known):
    run_build = build / "run"
    shutil.rmtree(run_build, ignore_errors=True)
    run_build.mkdir(parents=True)

    # Script tests run their benches through the runner under the build folder,
    # so they find the benches that the first pass built and reuse them. They
    # run in a second pass because a runner of their own would otherwise build
    # the same bench at the same time.
    passes = ([], [])
    for test in tests:
        args = list(test["args"])
        if test["bench"] == "python" and "--build" in args:
            args[args.index("--build") + 1] = str(build)
        elif test["name"] in known:
            args += KNOWN_ARGS
        passes[test["bench"] == "python"].append(" ".join([test["name"], test["bench"]] + args))

    env = dict(os.environ, AG_ROOT=str(ROOT), AG_SIM="verilator", AG_COVERAGE="1")
    passed = True
    for number, lines in enumerate(passes, 1):
        if not lines:
            continue
        list_path = build / f"tests_{number}.list"
        list_path.write_text("\n".join(lines) + "\n")
        proc = subprocess.run([sys.executable, str(ROOT / "dv/scripts/run_tests.py"), "--sim",
                               "verilator", "--list", str(list_path), "--known", options.known,
                               "--build", str(run_build), "--jobs", str(options.jobs),
                               "--build-jobs", str(options.build_jobs),
                               "--timeout", str(options.timeout)], env=env)
        passed = passed and proc.returncode == 0
    return passed


def read_points(path):
    """Points of a database written by the tool, as (fields, count)."""
    points = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            sys.exit(f"coverage: FAIL, {path}:{number} is not a coverage point")
        fields = {}
        for item in match.group(1).split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def span(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def unit_of(relative):
    parts = Path(relative).parts
    return parts[1] if len(parts) > 2 else "top"


def source_points(points):
    """Merge every instance of a point into one point of its source line.

    A point of a source file is hit when any instance of its module hit it in
    any test. The tool's merge keeps instances apart, because its key holds
    the hierarchy, so the key without the hierarchy names the source point.
    """
    merged = {}
    for fields, count in points:
        kind = fields.get("t")
        name = fields.get("f", "")
        if kind not in ("line", "branch") or not name:
            continue
        path = Path(name)
        if not path.is_absolute():
            continue
        try:
            relative = path.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            continue
        if not relative.startswith("rtl/"):
            continue
        key = (relative, int(fields.get("l", 0)), int(fields.get("n", 0)), kind,
               fields.get("o", ""))
        entry = merged.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] = max(entry["count"], count)
        entry["lines"] |= span(fields.get("S", "")) or {key[1]}
    return merged


def figures(merged):
    """Lines and branches hit and in total, per file."""
    per_file = defaultdict(lambda: {"line_hit": 0, "line_all": 0, "branch_hit": 0,
                                    "branch_all": 0, "missed": []})
    line_state = defaultdict(lambda: True)
    for (relative, number, column, kind, comment), entry in sorted(merged.items()):
        hit = entry["count"] > 0
        record = per_file[relative]
        if kind == "branch":
            record["branch_all"] += 1
            record["branch_hit"] += hit
            if not hit:
                record["missed"].append(f"{number}: branch {comment}")
        else:
            for line in entry["lines"]:
                line_state[(relative, line)] &= hit
            if not hit:
                lines = sorted(entry["lines"])
                where = f"{lines[0]}-{lines[-1]}" if len(lines) > 1 else f"{lines[0]}"
                record["missed"].append(f"{where}: line {comment}")
    for (relative, line), hit in line_state.items():
        per_file[relative]["line_all"] += 1
        per_file[relative]["line_hit"] += hit
    return per_file


def exclusions():
    """Coverage pragmas of the RTL and the file rules of the configuration."""
    found, problems = [], []
    for path in sorted((ROOT / "rtl").rglob("*.sv")):
        relative = path.relative_to(ROOT).as_posix()
        lines = path.read_text().splitlines()
        start = None
        for index, text in enumerate(lines):
            if re.search(r"//\s*verilator\s+coverage_off", text):
                if start is not None:
                    problems.append(f"{relative}:{index + 1}: coverage_off inside another")
                start = index
            elif re.search(r"//\s*verilator\s+coverage_on", text):
                if start is None:
                    problems.append(f"{relative}:{index + 1}: coverage_on without coverage_off")
                    continue
                # The reason is the comment just above the pragma, or just inside it
                reason = []
                above = start - 1
                while above >= 0 and re.match(r"\s*//(?!\s*verilator)", lines[above]):
                    reason.insert(0, lines[above].strip()[2:].strip())
                    above -= 1
                below = start + 1
                while not reason and below < index and re.match(r"\s*//(?!\s*verilator)",
                                                                lines[below]):
                    reason.append(lines[below].strip()[2:].strip())
                    below += 1
                code = [line.strip() for line in lines[start + 1:index]
                        if line.strip() and not line.strip().startswith("//")]
                if not reason:
                    problems.append(f"{relative}:{start + 1}: exclusion without a reason")
                found.append((relative, f"{start + 1}-{index + 1}",
                              code[0] if code else "", " ".join(reason)))
                start = None
        if start is not None:
            problems.append(f"{relative}:{start + 1}: coverage_off never ends")

    comment = []
    for text in CONFIG.read_text().splitlines():
        rule = re.match(r'\s*coverage_off\s+-file\s+"([^"]+)"', text)
        if rule:
            if not comment:
                problems.append(f"{CONFIG.relative_to(ROOT)}: {rule.group(1)} has no reason")
            found.append((rule.group(1), "file", "", " ".join(comment)))
            comment = []
        elif text.strip().startswith("//"):
            comment.append(text.strip()[2:].strip())
        else:
            comment = []
    return found, problems


def cover_bins(points):
    """Bins of the test plan's covergroups, summed over every test."""
    bins = defaultdict(int)
    for fields, count in points:
        if fields.get("t") != "covergroup" or not fields.get("f", "").endswith(COVER_FILE):
            continue
        group = fields.get("page", "").partition("/")[2]
        name = fields.get("h", "")
        if not name.startswith(group + "."):
            name = f"{group}.{name}"
        bins[name] += count
    return bins


def planned_groups():
    text = (ROOT / COVER_FILE).read_text()
    return re.findall(r"^\s*covergroup\s+(\w+)", text, re.MULTILINE)


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=str(ROOT / "dv/tests/tests.list"))
    parser.add_argument("--known", default=str(ROOT / "dv/tests/known_issues.list"))
    parser.add_argument("--build", default=str(ROOT / "build/coverage"))
    parser.add_argument("--jobs", type=int, default=run_tests.usable_cores())
    parser.add_argument("--build-jobs", type=int, default=run_tests.usable_cores())
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--test", help="run only the tests that this regular expression "
                        "matches; the figures then miss the other tests")
    parser.add_argument("--report-only", action="store_true",
                        help="merge the databases of the last run without running the tests")
    options = parser.parse_args()

    build = Path(options.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    tests = run_tests.read_list(Path(options.list))
    if options.test:
        tests = [test for test in tests if re.fullmatch(options.test, test["name"])]
        if not tests:
            sys.exit(f"coverage: no test matches {options.test}")
    known = run_tests.read_known(Path(options.known), "verilator")
    failures = []
    started = time.time()

    # TESTS
    if not options.report_only and not run_benches(options, build, tests, known):
        failures.append("a test that is not a known issue failed")
    run_seconds = time.time() - started

    databases = sorted((build / "run").rglob("coverage.dat"))
    benches = [test for test in tests if test["bench"] != "python"]
    if len(databases) < len(benches):
        failures.append(f"{len(databases)} databases from {len(benches)} bench tests")
    if not databases:
        print("coverage: FAIL, no database")
        return 1

    # MERGE AND ANNOTATION
    shutil.rmtree(build / "annotated", ignore_errors=True)
    merged_path = build / "merged.dat"
    tool("--write", merged_path, *databases)
    summary = tool(merged_path)
    annotation = tool("--annotate", build / "annotated", "--annotate-points",
                      "--annotate-min", 1, merged_path)
    points = read_points(merged_path)

    # LINES AND BRANCHES BY SOURCE LINE
    merged = source_points(points)
    per_file = figures(merged)
    out = ["Per instance, as the tool counts:", summary.strip(), annotation.strip(), ""]
    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    out.append(f"{'file':44} {'lines':>11} {'branches':>11}")
    for relative, record in sorted(per_file.items()):
        unit = per_unit[unit_of(relative)]
        unit[0] += record["line_hit"]
        unit[1] += record["line_all"]
        unit[2] += record["branch_hit"]
        unit[3] += record["branch_all"]
        out.append(f"{relative:44} {record['line_hit']:5}/{record['line_all']:<5} "
                   f"{record['branch_hit']:5}/{record['branch_all']:<5}")
    out.append("")
    out.append(f"{'unit':10} {'lines':>18} {'branches':>18}")
    total = [0, 0, 0, 0]
    for unit, value in sorted(per_unit.items()):
        total = [a + b for a, b in zip(total, value)]
        out.append(f"{unit:10} {value[0]:5}/{value[1]:<5} {percent(value[0], value[1]):5.1f}% "
                   f"{value[2]:5}/{value[3]:<5} {percent(value[2], value[3]):5.1f}%")
    line_figure = percent(total[0], total[1])
    branch_figure = percent(total[2], total[3])
    out.append(f"{'all RTL':10} {total[0]:5}/{total[1]:<5} {line_figure:5.1f}% "
               f"{total[2]:5}/{total[3]:<5} {branch_figure:5.1f}%")
    out.append("")
    out.append("Missed points:")
    for relative, record in sorted(per_file.items()):
        for item in record["missed"]:
            out.append(f"  {relative}:{item}")
    out.append("")

    # EXCLUSIONS
    found, problems = exclusions()
    out.append("Exclusions:")
    for where, lines, code, reason in found:
        out.append(f"  {where} {lines}: {code} | {reason}")
    failures += problems
    out.append("")

    # COVER POINTS
    bins = cover_bins(points)
    groups = planned_groups()
    seen_groups = {name.split(".", 1)[0] for name in bins}
    for group in groups:
        if group not in seen_groups:
            failures.append(f"covergroup {group} has no bin in the database")
    missed_bins = sorted(name for name, count in bins.items() if count == 0)
    out.append(f"Cover points: {len(bins) - len(missed_bins)} of {len(bins)} bins hit")
    for name in missed_bins:
        out.append(f"  not hit: {name}")
    out.append("")
    planned_total = len(bins) + len(PLANNED_PROPERTIES)

    user = defaultdict(int)
    for fields, count in points:
        path = Path(fields.get("f", ""))
        if fields.get("t") == "user" and path.is_absolute():
            try:
                relative = path.resolve().relative_to(ROOT).as_posix()
            except ValueError:
                continue
            user[(relative, fields.get("o", ""))] += count
    out.append("Cover properties of the RTL:")
    for (name, comment), count in sorted(user.items()):
        out.append(f"  {name} {comment}: {count}")
    planned_hit = 0
    for planned in PLANNED_PROPERTIES:
        if planned not in user:
            failures.append(f"cover property {planned[1]} of {planned[0]} is not in the database")
        elif user[planned] == 0:
            missed_bins.append(f"{planned[0]}:{planned[1]}")
        else:
            planned_hit += 1

    report = "\n".join(out) + "\n"
    (build / "report.txt").write_text(report)
    print(report, end="")

    # VERDICT
    print(f"coverage: {len(databases)} databases, tests in {run_seconds:.0f} s")
    print(f"coverage: lines {total[0]}/{total[1]} ({line_figure:.1f}%), branches "
          f"{total[2]}/{total[3]} ({branch_figure:.1f}%) by source line, target {TARGET:.0f}%")
    planned_seen = sum(1 for count in bins.values() if count > 0) + planned_hit
    print(f"coverage: cover points {planned_seen}/{planned_total} hit "
          f"({len(bins)} covergroup bins and {len(PLANNED_PROPERTIES)} cover properties)")
    for name in missed_bins:
        print(f"coverage: not hit: {name}")
    if total[1] == 0 or total[3] == 0:
        failures.append("no line or branch point of the RTL in the database")
    for kind, figure in (("lines", line_figure), ("branches", branch_figure)):
        if figure < TARGET:
            failures.append(f"{kind} at {figure:.1f}% under {TARGET:.0f}%")
    if not bins:
        failures.append("no cover point bin in the database")
    if missed_bins:
        failures.append(f"{len(missed_bins)} planned cover point bins not hit")
    for failure in failures:
        print(f"coverage: {failure}")
    # A missed figure may stand as a known issue, but a run that went wrong may not
    missed_target = all(re.search(r"under \d+%|cover point bins not hit", f) for f in failures)
    if failures and missed_target and "coverage" in known:
        print(f"coverage: below target, listed as a known issue: {known['coverage']}")
        return 0
    if failures:
        print("coverage: FAIL")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
