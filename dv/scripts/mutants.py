#!/usr/bin/env python3
"""Draw one-line RTL mutants into a table, and run each against its test."""

import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv/scripts"))
import run_tests  # noqa: E402

TABLE = ROOT / "dv/mutants/mutants.tsv"
UNITS = ROOT / "dv/mutants/units.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "ci", "waiver"]

# Fixed operator list, tried in this order; the first that applies is used
OPERATORS = [
    ("eq-to-ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne-to-eq", r"!=(?!=)", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<=\s)<(?=\s)", "<="),
    ("gt-to-ge", r"(?<=\s)>(?=\s)", ">="),
    ("ge-to-gt", r"(?<=\s)>=(?=\s)", ">"),
    ("not-dropped", r"!(?=[A-Za-z_(])", ""),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("fill-zero-to-one", r"'0\b", "'1"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("shift-right-less", r">>>? ?(\d+)", None),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
]

SKIP = re.compile(
    r"^\s*($|//|`|module\b|endmodule|input\b|output\b|logic\b|localparam\b|parameter\b|"
    r"typedef\b|import\b|end\b|endcase|begin\b|else\s*begin\s*$|\.|\)|\(|genvar|"
    r"always|initial|assign\s+\w+\s*=\s*\w+;\s*$|default:\s*;)")
# Reset branches, loop headers and constant loads give faults that no test
# can tell apart from a random start state, so they are not drawn
EXCLUDE = re.compile(r"rst_ni|\bfor\s*\(|^\s*[\w\[\]\.]+\s*<?=\s*(\d*'[bdh]?[0-9a-fA-F_]+|'[01]|\w+'\([^)]*\))\s*;")
CONTROL = re.compile(r"\bif\b|\bcase\b|\?|==|!=|&&|\|\||state|_q\s*<=\s*1'b")


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if not match:
            continue
        if name == "shift-right-less":
            amount = int(match.group(1))
            if amount <= 1:
                continue
            new = text[:match.start(1)] + str(amount - 1) + text[match.end(1):]
        else:
            new = text[:match.start()] + replacement + text[match.end():]
        return name, new
    return None, None


def candidates(unit_files):
    lines = []
    for unit, files in unit_files.items():
        for path in files:
            for number, text in enumerate((ROOT / path).read_text().splitlines(), 1):
                if "AG_ASSERT" in text or "AG_COVER" in text or "assert" in text:
                    continue
                if SKIP.match(text) or EXCLUDE.search(text):
                    continue
                code = text.split("//", 1)[0]
                operator, new = mutate(code)
                if operator is None:
                    continue
                kind = "control" if CONTROL.search(code) else "data"
                lines.append((unit, path, number, kind, operator, code.rstrip(), new.rstrip()))
    return lines


def shuf(items, seed):
    """Order items with the shuf utility, seeded so a draw can be repeated."""
    source = ROOT / "build/mutants/shuf.seed"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((str(seed) * 4096).encode())
    text = "\n".join(str(i) for i in range(len(items))) + "\n"
    proc = subprocess.run(["shuf", f"--random-source={source}"], input=text,
                          capture_output=True, text=True, check=True)
    return [items[int(i)] for i in proc.stdout.split()]


def read_units():
    units = {}
    with UNITS.open() as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if not row or row[0].startswith("#"):
                continue
            unit, test, files = row[0], row[1], row[2].split()
            units[unit] = {"test": test, "files": files}
    return units


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(options):
    units = read_units()
    if options.unit:
        units = {name: units[name] for name in options.unit}
    rows = read_table()
    taken = {(r["file"], r["line"]) for r in rows}
    pool = [c for c in candidates({u: v["files"] for u, v in units.items()})
            if (c[1], str(c[2])) not in taken]
    pool = shuf(pool, options.seed)
    control = [c for c in pool if c[3] == "control"]
    data = [c for c in pool if c[3] == "data"]
    # Round robin over units keeps each unit's share even
    picked = []
    for group, count in ((control, options.count // 2),
                         (data, options.count - options.count // 2)):
        by_unit = {}
        for item in group:
            by_unit.setdefault(item[0], []).append(item)
        while count > 0 and any(by_unit.values()):
            for unit in sorted(by_unit):
                if count > 0 and by_unit[unit]:
                    picked.append(by_unit[unit].pop(0))
                    count -= 1
    # Rows that left the table keep their ids unused
    next_id = max((int(r["id"][1:]) for r in rows), default=0) + 1
    for unit, path, number, kind, operator, old, new in picked:
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path,
                     "line": str(number), "kind": kind, "operator": operator,
                     "old": old.strip(), "new": new.strip(),
                     "test": units[unit]["test"], "ci": "no", "waiver": ""})
        next_id += 1
    write_table(rows)
    print(f"drew {len(picked)} mutants into {TABLE.relative_to(ROOT)}")


def squeeze(text):
    return " ".join(text.split())


def holds(line, old):
    """Whether a line holds the old text, with any spacing, which formatting moves."""
    return squeeze(old) in squeeze(line)


def locate(row):
    """Line of a row's old text: its recorded line, or its one place in the file."""
    path = ROOT / row["file"]
    if not path.exists():
        return None, "its file is gone"
    lines = path.read_text().splitlines()
    index = int(row["line"]) - 1
    if index < len(lines) and holds(lines[index], row["old"]):
        return index + 1, ""
    places = [number for number, text in enumerate(lines, 1) if holds(text, row["old"])]
    if len(places) == 1:
        return places[0], ""
    if not places:
        return None, "its old text is gone"
    return None, "its old text stands on lines " + ", ".join(map(str, places))


def follow_lines(rows):
    """Move rows whose lines shifted, and name the rows that cannot be found."""
    lost = {}
    moved = []
    for row in rows:
        number, problem = locate(row)
        if number is None:
            lost[row["id"]] = problem
        elif str(number) != row["line"]:
            moved.append(f"{row['id']} {row['file']}:{row['line']} -> {number}")
            row["line"] = str(number)
    return moved, lost


def apply_copy(row, work):
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "sw", "tools", "Makefile"):
        source = ROOT / item
        if source.is_dir():
            shutil.copytree(source, work / item, ignore=shutil.ignore_patterns("__pycache__"))
        elif source.exists():
            shutil.copy2(source, work / item)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or not holds(lines[index], row["old"]):
        return False
    if row["old"] in lines[index]:
        lines[index] = lines[index].replace(row["old"], row["new"], 1)
    else:
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + squeeze(lines[index]).replace(squeeze(row["old"]),
                                                              squeeze(row["new"]), 1) + "\n"
    target.write_text("".join(lines))
    return True


EQY_TEMPLATE = """[gold]
read_slang -I {root}/rtl/common {root}/rtl/common/ag_pkg.sv {gold} --top {top}
prep -top {top}

[gate]
read_slang -I {root}/rtl/common {root}/rtl/common/ag_pkg.sv {gate} --top {top}
prep -top {top}

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
"""


def prove_contract(row, work, config_template):
    """Prove a mutant equal to the original under its module's input contract."""
    proof = work / "proof"
    proof.mkdir(parents=True, exist_ok=True)
    config = proof / f"{row['id']}.sby"
    config.write_text(config_template.read_text().format(root=ROOT, gate=work / row["file"]))
    proc = subprocess.run(["sby", "-f", config.name], capture_output=True, text=True, cwd=proof,
                          env=run_tests.untokened_env())
    if proc.returncode == 0 and "DONE (PASS" in proc.stdout:
        return row, "proved", "equivalent by sby under the input contract"
    return row, "survived", "sby did not prove equivalence: " + proc.stdout[-300:]


def prove_row(row, work, jobs):
    """Prove a mutated module equal to the original with eqy."""
    # A row with a proof of its own holds the module's input contract there
    contract = TABLE.parent / f"{row['id']}.sby"
    if contract.exists():
        return prove_contract(row, work, contract)
    top = Path(row["file"]).stem
    proof = work / "proof"
    proof.mkdir(parents=True, exist_ok=True)
    config = proof / f"{row['id']}.eqy"
    config.write_text(EQY_TEMPLATE.format(root=ROOT, top=top, gold=ROOT / row["file"],
                                          gate=work / row["file"]))
    # A proof has hundreds of partitions, so it takes jobs of its own
    proc = subprocess.run(["eqy", "-j", str(jobs), "-f", config.name], capture_output=True,
                          text=True, cwd=proof, env=run_tests.untokened_env())
    if proc.returncode == 0 and "Successfully proved designs equivalent" in proc.stdout:
        return row, "proved", "equivalent by eqy"
    return row, "survived", "eqy did not prove equivalence: " + proc.stdout[-300:]


def run_row(row, options, jobs):
    work = Path(options.build) / row["id"]
    if not apply_copy(row, work):
        return row, "line-gone", ""
    if row["waiver"].startswith("equivalent:"):
        return prove_row(row, work, jobs)
    # The row holds a job slot, so the runner inside it takes none
    env = run_tests.untokened_env(dict(os.environ, AG_ROOT=str(work)))
    build = subprocess.run(["slang", "--top", "ag_top", "-f", str(work / "rtl/ag_top.f")],
                           capture_output=True, text=True, env=env)
    if build.returncode != 0:
        return row, "no-build", (build.stdout + build.stderr)[-400:]
    proc = subprocess.run([sys.executable, str(work / "dv/scripts/run_tests.py"),
                           "--test", row["test"], "--jobs", "1", "--stop-on-fail",
                           "--order", "list", "--known", "/dev/null",
                           "--build", str(work / "build"), "--timeout", str(options.timeout)],
                          capture_output=True, text=True, env=env)
    output = proc.stdout + proc.stderr
    if re.search(r"time-out after \d+ s", output):
        return row, "survived", "wall-clock time-out is no kill"
    summary = re.search(r"^(\d+) passed, (\d+) failed$", output, re.MULTILINE)
    if summary is None:
        return row, "survived", "the runner printed no summary"
    if int(summary.group(2)) > 0:
        caught = re.findall(r"^FAIL\s+(\S+)", output, re.MULTILINE)
        return row, "killed", " ".join(caught)
    return row, "survived", output[-300:]


def read_results(path):
    """Verdict and seed of each test in a results file of the runner."""
    results = {}
    if not Path(path).exists():
        return results
    for line in Path(path).read_text().splitlines():
        words = line.split("\t")
        if len(words) >= 3:
            results[words[0]] = (words[1], words[2])
    return results


def run(options):
    if not TABLE.exists():
        print(f"mutants: no table at {TABLE.relative_to(ROOT)}")
        print("mutants: 0 killed or proved equivalent, 1 survived, 0 waived, 0 not judged")
        return 1
    table = read_table()
    moved, lost = follow_lines(table)
    if moved:
        write_table(table)
        for item in moved:
            print(f"mutants: moved {item}")
    for row in table:
        if row["id"] in lost:
            print(f"{row['id']} not found: {lost[row['id']]} in {row['file']}")
    rows = [r for r in table if (r["ci"] == "yes" or options.all) and r["id"] not in lost]
    if options.row:
        rows = [r for r in table if r["id"] in options.row and r["id"] not in lost]
        lost = {key: value for key, value in lost.items() if key in options.row}
    if not rows and not lost:
        print("mutants: no rows have joined CI")
        print("mutants: 0 killed or proved equivalent, 0 survived, 0 waived, 0 not judged")
        return 0

    # Every test set must pass on the design as it is, or a kill means nothing.
    # A set whose every test passed with its own seed in the results of a test
    # run on the same tree is taken from there.
    failing = set()
    listed = run_tests.read_list(ROOT / "dv/tests/tests.list")
    earlier = read_results(options.baseline) if options.baseline else {}
    for pattern in sorted({r["test"] for r in rows}):
        matched = [test for test in listed
                   if test["name"] == pattern or re.fullmatch(pattern, test["name"])]
        if matched and all(earlier.get(test["name"]) == ("PASS", run_tests.seed_of(test["args"]))
                           for test in matched):
            print(f"mutants: baseline of {pattern} passed in {options.baseline}")
            continue
        proc = subprocess.run([sys.executable, str(ROOT / "dv/scripts/run_tests.py"),
                               "--test", pattern, "--jobs", str(options.jobs),
                               "--known", "/dev/null",
                               "--build", str(Path(options.build) / "baseline"),
                               "--timeout", str(options.timeout)],
                              capture_output=True, text=True)
        if proc.returncode != 0:
            failing.add(pattern)
            caught = re.findall(r"^FAIL\s.*$", proc.stdout, re.MULTILINE)
            print(f"mutants: baseline of {pattern} fails, its rows are not judged")
            print("   " + "\n   ".join(caught or [proc.stdout[-300:] + proc.stderr[-300:]]))
    unjudged = [r for r in rows if r["test"] in failing]
    for row in unjudged:
        print(f"{row['id']} {row['unit']:8} not judged {row['test']}")
    rows = [r for r in rows if r["test"] not in failing]
    # Proofs take longest, so they start first, and then the rows whose tests
    # took longest in the recorded run
    durations = run_tests.read_durations(ROOT / "dv/tests/durations.tsv")

    def row_seconds(row):
        return sum(durations.get(test["name"], 0.0) for test in listed
                   if test["name"] == row["test"] or re.fullmatch(row["test"], test["name"]))

    rows.sort(key=lambda r: (not r["waiver"].startswith("equivalent:"), -row_seconds(r)))

    tokens = run_tests.JobTokens()

    # A proof runs eqy with one job for each slot it holds
    def run_in_slot(row):
        token = tokens.take()
        if row["waiver"].startswith("equivalent:"):
            token += tokens.take_free(options.jobs - 1)
        try:
            return run_row(row, options, len(token) if token else options.jobs)
        finally:
            tokens.give(token)

    killed = survived = waived = 0
    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for row, verdict, detail in pool.map(run_in_slot, rows):
            if verdict in ("line-gone", "no-build"):
                print(f"{row['id']} {verdict}: the row must leave the table")
                survived += 1
                continue
            if verdict == "proved":
                killed += 1
            elif verdict == "survived" and row["waiver"] and not row["waiver"].startswith("equivalent:"):
                verdict = "waived"
                waived += 1
            elif verdict == "survived":
                survived += 1
            else:
                killed += 1
            print(f"{row['id']} {row['unit']:8} {verdict:9} {row['test']} "
                  f"{row['file']}:{row['line']}", flush=True)
            if verdict == "killed":
                print(f"   caught by {detail}")
            if verdict == "survived" and detail:
                print("   " + detail.strip().replace("\n", "\n   "))
    survived += len(lost)
    print(f"mutants: {killed} killed or proved equivalent, {survived} survived, {waived} waived, "
          f"{len(unjudged)} not judged")
    return 1 if survived or unjudged else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--count", type=int, default=30)
    draw_parser.add_argument("--seed", type=int, default=1)
    draw_parser.add_argument("--unit", action="append",
                             help="draw only from this unit (repeatable)")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    run_parser.add_argument("--timeout", type=int, default=600)
    run_parser.add_argument("--all", action="store_true", help="also rows not yet in CI")
    run_parser.add_argument("--row", action="append", help="run only this row (repeatable)")
    run_parser.add_argument("--build", default=str(ROOT / "build/mutants"))
    run_parser.add_argument("--baseline",
                            help="results of a test run on this tree (make test TEST_RESULTS=)")
    options = parser.parse_args()
    if options.command == "draw":
        draw(options)
        return 0
    return run(options)


if __name__ == "__main__":
    sys.exit(main())
