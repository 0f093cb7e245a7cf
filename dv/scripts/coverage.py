#!/usr/bin/env python3

import argparse
import os
import re
import shutil
import subprocess
import sys
import time
from collections import defaultdict
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/scripts"))
import run_tests  # noqa: E402

TARGET = 90.0
UNIT_ORDER = ["common", "regs", "sense", "seq", "comp", "pm", "dpwm", "prot", "top"]
KINDS = ("line", "branch", "all")

# Known-issue tests stop at their first $error and would leave no database
KNOWN_ARGS = ["+verilator+error+limit+100000"]


class CoverageError(Exception):
    pass


def elapsed(start):
    return f"{time.time() - start:.0f} s"


# TEST LIST

def write_list(tests, known, build, path):
    lines = []
    for test in tests:
        args = list(test["args"])
        if test["bench"] == "python":
            # A script test that calls the runner puts its runs under <build>/run,
            # where the benches built here are found
            if "--build" in args:
                args[args.index("--build") + 1] = str(build)
        elif test["name"] in known:
            args += KNOWN_ARGS
        lines.append(" ".join([test["name"], test["bench"]] + args))
    path.write_text("\n".join(lines) + "\n")


# BENCH BUILDS

def prebuild(tests, run_build, log_dir, jobs):
    counts = defaultdict(int)
    for test in tests:
        if test["bench"] != "python":
            counts[test["bench"]] += 1
    benches = sorted(counts, key=lambda bench: -counts[bench])
    lock_table = {}

    def build_one(bench):
        build = run_build / "verilator" / bench.replace("/", "_")
        start = time.time()
        try:
            top, _, filelist, c_files = run_tests.bench_files(bench, build)
        except (OSError, ValueError) as error:
            return bench, False, str(error), start
        binary, text = run_tests.verilator_build(bench, top, filelist, c_files,
                                                 build, lock_table)
        (log_dir / f"build_{bench.replace('/', '_')}.log").write_text(text)
        return bench, binary is not None, text, start

    failed = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for bench, built, text, start in pool.map(build_one, benches):
            print(f"{'BUILT' if built else 'FAIL':5} {bench:36} {elapsed(start):>9}",
                  flush=True)
            if not built:
                print("\n".join(text.strip().splitlines()[-20:]))
                failed.append(bench)
    if failed:
        raise CoverageError(f"bench build failed: {' '.join(failed)}")


# TEST RUN

def run_suite(tests, list_path, known_path, run_build, log_dir, jobs):
    cmd = [sys.executable, str(ROOT / "dv/scripts/run_tests.py"), "--sim", "verilator",
           "--list", str(list_path), "--known", str(known_path), "--build", str(run_build),
           "--jobs", str(jobs)]
    verdicts = {}
    with open(log_dir / "run_tests.log", "w") as log:
        proc = subprocess.Popen(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, cwd=ROOT)
        for line in proc.stdout:
            print(line, end="", flush=True)
            log.write(line)
            match = re.match(r"(PASS|FAIL|KNOWN)\s+(\S+)", line)
            if match:
                verdicts[match.group(2)] = match.group(1)
        proc.wait()

    missing = [test["name"] for test in tests if test["name"] not in verdicts]
    failed = [name for name, verdict in verdicts.items() if verdict == "FAIL"]
    if missing:
        raise CoverageError(f"no verdict for {' '.join(missing)}")
    if failed or proc.returncode != 0:
        raise CoverageError(f"tests failed: {' '.join(failed) or 'see run_tests.log'}")
    return verdicts


def find_databases(tests, verdicts, run_build):
    found = set(run_build.rglob("coverage.dat"))
    expected = set()
    lost = []
    for test in tests:
        if test["bench"] == "python":
            continue
        path = (run_build / "verilator" / test["bench"].replace("/", "_")
                / f"run_{test['name']}" / "coverage.dat")
        expected.add(path)
        if path not in found:
            lost.append(test["name"])
    script_tests = [test["name"] for test in tests if test["bench"] == "python"]
    if script_tests and not found - expected:
        lost += script_tests

    known_lost = [name for name in lost if verdicts.get(name) == "KNOWN"]
    hard_lost = [name for name in lost if name not in known_lost]
    if hard_lost:
        raise CoverageError(f"no coverage database from {' '.join(hard_lost)}")
    return sorted(found), known_lost


# COVERAGE DATABASE

def parse_database(path):
    points = []
    for line in path.read_text(errors="replace").splitlines():
        match = re.match(r"C '(.*)' (\d+)$", line)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            key, sep, value = item.partition("\x02")
            if sep:
                fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def write_database(points, path):
    order = ["f", "l", "n", "t", "page", "o", "S", "h"]
    with open(path, "w") as out:
        out.write("# SystemC::Coverage-3\n")
        for point in points:
            keys = [key for key in order if key in point]
            keys += [key for key in point if key not in order and key != "count"]
            body = "".join(f"\x01{key}\x02{point[key]}" for key in keys)
            out.write(f"C '{body}' {point['count']}\n")


# EXCLUSIONS

def find_lines(source, anchor):
    """Lines of an anchor: one line, or a range written as 'first .. last'."""
    body = source.read_text().splitlines()
    first, sep, last = anchor.partition(" .. ")
    hits = [index for index, text in enumerate(body, 1) if first in text]
    if len(hits) != 1:
        raise CoverageError(f"'{first}' is on {len(hits)} lines of {source.name}, "
                            "need exactly one")
    if not sep:
        return hits[0], hits[0]
    for index in range(hits[0], len(body) + 1):
        if last in body[index - 1]:
            return hits[0], index
    raise CoverageError(f"'{last}' does not follow '{first}' in {source.name}")


def read_exclusions(path):
    rules = []
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        text = raw.strip()
        if not text or text.startswith("#"):
            continue
        fields = [field.strip() for field in text.split("|")]
        if len(fields) != 4 or not all(fields):
            raise CoverageError(f"{path}:{number}: need file | anchor | kind | reason")
        file_name, anchor, kind, reason = fields
        kind, _, comment = kind.partition("/")
        if kind not in KINDS:
            raise CoverageError(f"{path}:{number}: kind must be one of {', '.join(KINDS)}")
        source = ROOT / file_name
        if not source.exists():
            raise CoverageError(f"{path}:{number}: {file_name} does not exist")
        try:
            lines = None if anchor == "*" else find_lines(source, anchor)
        except CoverageError as error:
            raise CoverageError(f"{path}:{number}: {error}") from None
        rules.append({"where": f"{path.name}:{number}", "file": str(source), "lines": lines,
                      "kind": kind, "comment": comment, "reason": reason, "used": 0})
    return rules


def excluded_by(point, rules):
    for rule in rules:
        if point["f"] != rule["file"] or rule["kind"] not in ("all", point["t"]):
            continue
        if rule["comment"] and point.get("o") != rule["comment"]:
            continue
        if rule["lines"] and not rule["lines"][0] <= int(point["l"]) <= rule["lines"][1]:
            continue
        return rule
    return None


# SUMMARY

def summarize(points):
    """Merge instances of one source point and count lines and branches per file."""
    merged = {}
    for point in points:
        key = (point["f"], point["l"], point.get("n", ""), point["t"], point.get("o", ""))
        if key in merged:
            merged[key]["count"] += point["count"]
        else:
            merged[key] = dict(point)

    files = defaultdict(lambda: {"lines": {}, "branches": [0, 0], "missed": []})
    for point in merged.values():
        if point["t"] not in ("line", "branch"):
            continue
        entry = files[point["f"]]
        for line in line_set(point.get("S", "")):
            entry["lines"][line] = entry["lines"].get(line, False) or point["count"] > 0
        if point["t"] == "branch":
            entry["branches"][1] += 1
            entry["branches"][0] += point["count"] > 0
        if point["count"] == 0:
            entry["missed"].append(point)
    return files, merged


def figures(entry):
    lines = entry["lines"]
    return sum(lines.values()), len(lines), entry["branches"][0], entry["branches"][1]


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def unit_of(path):
    parts = Path(path).relative_to(ROOT / "rtl").parts
    return parts[0] if len(parts) > 1 else "rtl"


def table_row(name, line_hit, line_total, branch_hit, branch_total):
    return (f"{name:40} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):6.1f}%"
            f" {branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):6.1f}%"
            f" {percent(line_hit + branch_hit, line_total + branch_total):6.1f}%")


def build_report(files, merged, excluded, unmeasured, known_lost, databases):
    header = f"{'':40} {'lines':>14} {'':7} {'branches':>14} {'':7} {'both':>7}"
    units = defaultdict(lambda: [0, 0, 0, 0])
    file_rows = []
    for path in sorted(files, key=lambda p: (UNIT_ORDER.index(unit_of(p))
                                              if unit_of(p) in UNIT_ORDER else 99, p)):
        numbers = figures(files[path])
        unit = units[unit_of(path)]
        for index, value in enumerate(numbers):
            unit[index] += value
        file_rows.append(table_row(str(Path(path).relative_to(ROOT)), *numbers))
    total = [sum(unit[index] for unit in units.values()) for index in range(4)]

    report = ["RTL line and branch coverage", "", "Per unit", header]
    report += [table_row(unit, *units[unit]) for unit in
               sorted(units, key=lambda u: UNIT_ORDER.index(u) if u in UNIT_ORDER else 99)]
    report += [table_row("all RTL", *total), "", "Per file", header] + file_rows

    report += ["", "RTL files without coverage points"]
    report += [f"  {Path(path).relative_to(ROOT)}" for path in unmeasured] or ["  none"]

    report += ["", "Cover properties"]
    covers = sorted((point for point in merged.values() if point["t"] == "user"),
                    key=lambda p: (p["f"], int(p["l"])))
    for point in covers:
        where = f"{Path(point['f']).relative_to(ROOT)}:{point['l']}"
        report.append(f"  {point.get('o', '?'):28} {point['count']:10}  {where}")
    if not covers:
        report.append("  none")

    report += ["", "Excluded points"]
    for point, rule in excluded:
        where = f"{Path(point['f']).relative_to(ROOT)}:{point['l']}"
        report.append(f"  {where:40} {point['t']:6} {point.get('o', ''):10} "
                      f"{point['count']:8}  {rule['reason']}")
    if not excluded:
        report.append("  none")

    report += ["", "Uncovered points"]
    for path in sorted(files):
        for point in sorted(files[path]["missed"], key=lambda p: (int(p["l"]), p.get("n", ""))):
            where = f"{Path(path).relative_to(ROOT)}:{point['l']}"
            report.append(f"  {where:40} {point['t']:6} {point.get('o', ''):10} "
                          f"lines {point.get('S', point['l'])}")

    report += ["", f"{len(databases)} coverage databases merged"]
    for name in known_lost:
        report.append(f"known issue {name} left no database, so its coverage is missing")
    return report, total


# MAIN

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=str(ROOT / "dv/tests/tests.list"))
    parser.add_argument("--known", default=str(ROOT / "dv/tests/known_issues.list"))
    parser.add_argument("--exclusions", default=str(ROOT / "dv/coverage/exclusions.txt"))
    parser.add_argument("--build", default=str(ROOT / "build/coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    options = parser.parse_args()

    start = time.time()
    build = Path(options.build).resolve()
    run_build = build / "run"
    log_dir = build / "logs"
    annotated = build / "annotated"
    for stale in (run_build, log_dir, annotated):
        shutil.rmtree(stale, ignore_errors=True)
    for stale in ("merged.dat", "rtl.dat", "report.txt"):
        (build / stale).unlink(missing_ok=True)
    log_dir.mkdir(parents=True)

    os.environ.update(AG_ROOT=str(ROOT), AG_SIM="verilator", AG_COVERAGE="1")
    tests = run_tests.read_list(Path(options.list))
    known = run_tests.read_known(Path(options.known))
    rules = read_exclusions(Path(options.exclusions))
    list_path = build / "tests.list"
    write_list(tests, known, build, list_path)

    # Build and run
    print(f"coverage: building the benches in {run_build}", flush=True)
    prebuild(tests, run_build, log_dir, options.jobs)
    built = time.time()
    print(f"coverage: benches built after {elapsed(start)}", flush=True)
    verdicts = run_suite(tests, list_path, Path(options.known).resolve(), run_build, log_dir,
                         options.jobs)
    ran = time.time()
    databases, known_lost = find_databases(tests, verdicts, run_build)

    # Merge
    merged_path = build / "merged.dat"
    proc = subprocess.run(["verilator_coverage", "--write", str(merged_path)]
                          + [str(path) for path in databases],
                          capture_output=True, text=True)
    if proc.returncode != 0 or not merged_path.exists():
        raise CoverageError(f"merge failed: {(proc.stdout + proc.stderr).strip()[-400:]}")
    points = parse_database(merged_path)
    if not points:
        raise CoverageError(f"{merged_path} holds no coverage points")

    # RTL points and exclusions
    rtl_root = str(ROOT / "rtl") + os.sep
    kept, excluded = [], []
    for point in points:
        if not point.get("f", "").startswith(rtl_root):
            continue
        rule = excluded_by(point, rules)
        if rule:
            rule["used"] += 1
            excluded.append((point, rule))
        else:
            kept.append(point)
    if not kept:
        raise CoverageError("the database holds no RTL points")
    unused = [rule["where"] for rule in rules if not rule["used"]]
    if unused:
        raise CoverageError(f"exclusions that match no point: {' '.join(unused)}")

    rtl_path = build / "rtl.dat"
    write_database(kept, rtl_path)
    proc = subprocess.run(["verilator_coverage", "--annotate", str(annotated),
                           "--annotate-min", "1", "--annotate-points", str(rtl_path)],
                          capture_output=True, text=True)
    if proc.returncode != 0:
        raise CoverageError(f"annotation failed: {(proc.stdout + proc.stderr).strip()[-400:]}")

    # Report
    files, merged = summarize(kept)
    excluded_merged = {}
    for point, rule in excluded:
        key = (point["f"], point["l"], point.get("n", ""), point["t"], point.get("o", ""))
        if key in excluded_merged:
            excluded_merged[key][0]["count"] += point["count"]
        else:
            excluded_merged[key] = (dict(point), rule)
    measured = {point["f"] for point in points}
    unmeasured = [str(path) for path in sorted((ROOT / "rtl").rglob("*.sv"))
                  if str(path) not in measured]
    report, total = build_report(files, merged, list(excluded_merged.values()), unmeasured,
                                 known_lost, databases)
    (build / "report.txt").write_text("\n".join(report) + "\n")
    print("\n".join(report[:report.index("Cover properties") - 1]))
    for name in known_lost:
        print(f"coverage: known issue {name} left no database")

    line_hit, line_total, branch_hit, branch_total = total
    overall = percent(line_hit + branch_hit, line_total + branch_total)
    print(f"coverage: report in {build / 'report.txt'}, annotated sources in {annotated}")
    print(f"coverage: build {built - start:.0f} s, tests {ran - built:.0f} s, "
          f"report {time.time() - ran:.0f} s, total {elapsed(start)}")
    print(f"coverage: RTL lines {percent(line_hit, line_total):.1f}%, branches "
          f"{percent(branch_hit, branch_total):.1f}%, lines and branches {overall:.1f}% "
          f"against a target of {TARGET:.0f}%")
    if overall < TARGET:
        if "coverage" in known:
            print(f"coverage: below target, listed as a known issue: {known['coverage']}")
            return 0
        print("coverage: FAIL, below target")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        print(f"coverage: FAIL, {error}")
        sys.exit(1)
