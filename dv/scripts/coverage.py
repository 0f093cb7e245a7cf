#!/usr/bin/env python3
"""Line and branch coverage of the registered tests, measured by Verilator."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/scripts"))
import run_tests  # noqa: E402

TARGET = 90.0

# Known-issue tests stop at their first $error and would leave no database
KNOWN_ARGS = ["+verilator+error+limit+100000"]


def tool(*args):
    proc = subprocess.run(["verilator_coverage", *map(str, args)], capture_output=True,
                          text=True)
    if proc.returncode != 0:
        sys.exit(f"coverage: FAIL, verilator_coverage {args[0]}: "
                 f"{(proc.stdout + proc.stderr).strip()[-400:]}")
    return proc.stdout


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", default=str(ROOT / "dv/tests/tests.list"))
    parser.add_argument("--known", default=str(ROOT / "dv/tests/known_issues.list"))
    parser.add_argument("--build", default=str(ROOT / "build/coverage"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    options = parser.parse_args()

    build = Path(options.build).resolve()
    run_build = build / "run"
    for stale in (run_build, build / "annotated"):
        shutil.rmtree(stale, ignore_errors=True)
    run_build.mkdir(parents=True)

    # Script tests build their benches under the same folder
    tests = run_tests.read_list(Path(options.list))
    known = run_tests.read_known(Path(options.known))
    lines = []
    for test in tests:
        args = list(test["args"])
        if test["bench"] == "python" and "--build" in args:
            args[args.index("--build") + 1] = str(run_build)
        elif test["name"] in known:
            args += KNOWN_ARGS
        lines.append(" ".join([test["name"], test["bench"]] + args))
    list_path = build / "tests.list"
    list_path.write_text("\n".join(lines) + "\n")

    env = dict(os.environ, AG_ROOT=str(ROOT), AG_SIM="verilator", AG_COVERAGE="1")
    proc = subprocess.run([sys.executable, str(ROOT / "dv/scripts/run_tests.py"), "--sim",
                           "verilator", "--list", str(list_path), "--known", options.known,
                           "--build", str(run_build), "--jobs", str(options.jobs)], env=env)
    if proc.returncode != 0:
        sys.exit("coverage: FAIL, tests failed")

    databases = sorted(run_build.rglob("coverage.dat"))
    benches = [test for test in tests if test["bench"] != "python"]
    if len(databases) < len(benches):
        sys.exit(f"coverage: FAIL, {len(databases)} databases from {len(benches)} bench tests")

    merged = build / "merged.dat"
    tool("--write", merged, *databases)
    annotation = tool("--annotate", build / "annotated", "--annotate-min", 1, merged)
    summary = tool("--report", "summary", merged)
    (build / "report.txt").write_text(summary + annotation)
    print(summary + annotation, end="")

    figures = {}
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", summary,
                          re.MULTILINE)
        if not match or int(match.group(2)) == 0:
            sys.exit(f"coverage: FAIL, no {kind} figure in the summary")
        figures[kind] = int(match.group(1)), int(match.group(2))
    hit = sum(value[0] for value in figures.values())
    total = sum(value[1] for value in figures.values())
    overall = 100.0 * hit / total
    print(f"coverage: {len(databases)} databases, lines and branches {hit}/{total} "
          f"({overall:.1f}%) against a target of {TARGET:.0f}%")
    if overall < TARGET:
        if "coverage" in known:
            print(f"coverage: below target, listed as a known issue: {known['coverage']}")
            return 0
        print("coverage: FAIL, below target")
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
