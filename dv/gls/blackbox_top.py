#!/usr/bin/env python3
"""Write a copy of the top-level testbench that holds only the named tests."""

import argparse
import re
import sys
from pathlib import Path

INCLUDE = re.compile(r'^\s*`include\s+"(tests/[^"]+)"')
TEST_LINE = re.compile(r'^\s*`TB_TEST\(\s*"([^"]+)"\s*,\s*(\w+)\(')
TASK = re.compile(r'^\s*task\s+automatic\s+(\w+)\s*\(', re.MULTILINE)

# A flat netlist has none of the block's inner nets, nor the model that watches them.
WHITE_BOX = re.compile(r'\bu_dut\.|\bmdl_')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--source", required=True, type=Path)
    parser.add_argument("--output", required=True, type=Path)
    parser.add_argument("--tests", required=True, nargs="+")
    options = parser.parse_args()

    source_lines = options.source.read_text().splitlines()
    bench_dir = options.source.parent

    # TESTS AND THEIR TASKS
    wanted_tasks = {}
    for line in source_lines:
        test = TEST_LINE.match(line)
        if test and test.group(1) in options.tests:
            wanted_tasks[test.group(2)] = test.group(1)
    missing = sorted(set(options.tests) - set(wanted_tasks.values()))
    if missing:
        sys.exit(f"{options.source}: no such test: {' '.join(missing)}")

    # COPY
    lines = []
    for line in source_lines:
        include = INCLUDE.match(line)
        if include:
            text = (bench_dir / include.group(1)).read_text()
            if not set(TASK.findall(text)) & set(wanted_tasks):
                continue
            if WHITE_BOX.search(text):
                sys.exit(f"{include.group(1)} reaches inside the block and cannot run on the netlist")
        test = TEST_LINE.match(line)
        if test and test.group(1) not in options.tests:
            continue
        lines.append(line)

    options.output.parent.mkdir(parents=True, exist_ok=True)
    text = "\n".join(lines) + "\n"
    if not options.output.exists() or options.output.read_text() != text:
        options.output.write_text(text)


if __name__ == "__main__":
    main()
