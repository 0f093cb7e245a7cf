#!/usr/bin/env python3
"""Run the registered tests in parallel and print a pass/fail summary."""

import argparse
import hashlib
import os
import re
import shlex
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
WRITE_LOCK = threading.Lock()
VL_LEVELS = ROOT / "dv/scripts/verilator_levels.mk"


def expand(text):
    return text.replace("${AG_ROOT}", str(ROOT)).replace("$AG_ROOT", str(ROOT))


def read_list(path):
    tests = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        words = line.split()
        if len(words) < 2:
            sys.exit(f"{path}:{number}: a test needs a name and a bench")
        tests.append({"name": words[0], "bench": words[1], "args": words[2:]})
    return tests


def read_known(path, sim):
    """Known issues of a run. A name written test@sim holds for that simulator only."""
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                name, _, only = name.partition("@")
                if not only or only == sim:
                    known[name] = reason.strip()
    return known


def bench_files(bench, build):
    """Expand a bench's file lists into the build folder."""
    folder = ROOT / bench
    sv_list = folder / "bench.f"
    if not sv_list.exists():
        raise FileNotFoundError(f"missing {sv_list}")
    source = sv_list.read_text()
    lines = source.splitlines()
    match = re.match(r"//\s*top:\s*(\S+)", lines[0]) if lines else None
    if not match:
        raise ValueError(f"{sv_list}: first line must name the top")
    top = match.group(1)
    dut_match = re.match(r"//\s*dut:\s*(\S+)", lines[1]) if len(lines) > 1 else None
    dut = dut_match.group(1) if dut_match else None
    build.mkdir(parents=True, exist_ok=True)
    expanded = build / "bench.f"
    text = expand(source)
    with WRITE_LOCK:
        if not expanded.exists() or expanded.read_text() != text:
            expanded.write_text(text)
    c_files = []
    c_list = folder / "bench.c.f"
    if c_list.exists():
        for line in c_list.read_text().splitlines():
            line = line.split("#", 1)[0].strip()
            if line:
                c_files.append(expand(line))
    return top, dut, expanded, c_files


def seed_of(args):
    for word in args:
        if word.startswith("+SEED="):
            return word.split("=", 1)[1]
    return "1"


def test_of(name, args):
    """Test that a list entry runs: its +TEST, which a seed variant shares."""
    for word in args:
        if word.startswith("+TEST="):
            return word.split("=", 1)[1]
    return name


def source_digest(extra):
    """Digest of every design, bench and property source, by content.

    Modification times are not used, because a copy or a sync may keep the
    older time of a changed file.
    """
    digest = hashlib.sha1()
    paths = []
    for folder in ("rtl", "dv", "sw", "formal"):
        paths += sorted(path for path in (ROOT / folder).rglob("*")
                        if path.suffix in (".sv", ".svh", ".v", ".f", ".c", ".h", ".vlt", ".mk"))
    for path in paths + [Path(name) for name in extra]:
        if path.is_file():
            digest.update(str(path).encode() + b"\0" + path.read_bytes())
    return digest.hexdigest()


def usable_cores():
    return len(os.sched_getaffinity(0))


class JobTokens:
    """Job slots shared by every runner of a CI run, one byte each in a FIFO.

    A runner takes a byte before it starts a test and puts it back after, so
    the steps that run side by side never run more tests than there are
    slots. Without AG_JOB_TOKENS every take and give is free.
    """

    def __init__(self):
        path = os.environ.get("AG_JOB_TOKENS")
        self.handle = os.open(path, os.O_RDWR) if path else None
        self.spare = os.open(path, os.O_RDWR | os.O_NONBLOCK) if path else None

    def take(self):
        if self.handle is None:
            return b""
        while True:
            token = os.read(self.handle, 1)
            if token:
                return token

    def take_free(self, most):
        """Up to most more slots, those that are free now."""
        if self.spare is None or most <= 0:
            return b""
        try:
            return os.read(self.spare, most)
        except BlockingIOError:
            return b""

    def give(self, token):
        if self.handle is not None and token:
            os.write(self.handle, token)


def untokened_env(env=None):
    """Environment of a child that runs inside a slot its parent holds."""
    env = dict(os.environ if env is None else env)
    env.pop("AG_JOB_TOKENS", None)
    return env


def read_durations(path):
    """Seconds of each test in a recorded full run of the default simulator."""
    durations = {}
    if path.exists():
        for line in path.read_text().splitlines():
            words = line.split("#", 1)[0].split()
            if len(words) == 2:
                durations[words[0]] = float(words[1])
    return durations


def record_durations(log, path):
    """Table of the seconds that a full run printed for each test."""
    seconds = {}
    for line in Path(log).read_text().splitlines():
        match = re.match(r"(PASS|FAIL|KNOWN)\s+(\S+)\s+([0-9.]+) s", line)
        if match:
            seconds[match.group(2)] = float(match.group(3))
    if not seconds:
        sys.exit(f"{log} holds no test result")
    header = ("# Wall seconds of each test in a full run of the default simulator, which\n"
              "# order the queue. Written by dv/scripts/run_tests.py --record-durations\n"
              "# from the runner's printed results.\n")
    path.write_text(header + "".join(f"{name:40} {seconds[name]:7.1f}\n"
                                     for name in sorted(seconds)))
    print(f"{len(seconds)} durations written to {path}")


class Queue:
    """Tests in the order they start.

    The longest tests start first, so that none of them is left to run alone
    at the end. Their seconds in the default simulator also rank them in
    Verilator, which keeps nearly the same order. In Verilator a test whose
    bench is still being built is passed over while another test can run, and
    a bench that no job builds yet is claimed by the job that takes its first
    test. One bench is built at a time, because each build compiles on every
    core and several at once would need more memory than the machine has.
    """

    def __init__(self, tests, durations, sim, by_duration):
        if by_duration:
            # A test without a record may be long, so it goes first
            tests = sorted(tests, key=lambda test: -durations.get(test["name"], float("inf")))
        self.tests = list(tests)
        self.verilator = sim == "verilator"
        self.state = {}
        self.condition = threading.Condition()

    def take(self):
        with self.condition:
            while self.tests:
                ready = [index for index, test in enumerate(self.tests)
                         if not self.verilator or test["bench"] == "python"
                         or self.state.get(test["bench"]) == "built"]
                unbuilt = [index for index, test in enumerate(self.tests)
                           if self.verilator and test["bench"] != "python"
                           and test["bench"] not in self.state]
                # A bench is built as soon as no other build runs, so that the
                # builds do not pile up at the end
                if unbuilt and "building" not in self.state.values():
                    choice = unbuilt[0]
                else:
                    choice = ready[0] if ready else None
                if choice is not None:
                    test = self.tests.pop(choice)
                    if self.verilator and test["bench"] != "python":
                        self.state.setdefault(test["bench"], "building")
                    self.condition.notify_all()
                    return test
                self.condition.wait()
            return None

    def built(self, bench):
        with self.condition:
            self.state[bench] = "built"
            self.condition.notify_all()


def verilator_build(bench, top, filelist, c_files, build, lock_table, build_jobs):
    """Build a bench once with Verilator; later tests reuse the binary."""
    binary = build / "obj" / f"V{top}"
    stamp = build / "obj" / "build.cmd"
    include = subprocess.run(["verilator", "--getenv", "VERILATOR_ROOT"],
                             capture_output=True, text=True).stdout.strip()
    objects = [build / "c" / (Path(source).stem + ".o") for source in c_files]

    # Verilator would otherwise join its C++ files into one for each compile
    # job, and the top-level bench would then compile as a few huge files that
    # take most of the build and finish far apart
    cmd = ["verilator", "--binary", "--output-groups", "0", "--timing", "--assert", "-O2",
           "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-assign", "unique",
           "--x-initial", "unique", "--Mdir", str(build / "obj"), "--top-module", top,
           "-f", str(filelist)] + [str(obj) for obj in objects] + ["-LDFLAGS", "-lm"]
    # Optimization levels by file come from a makefile of ours. The C++
    # flags come after them, so AG_VL_CFLAGS must hold no level.
    cmd += ["-MAKEFLAGS", f"-f {VL_LEVELS}"]
    if os.environ.get("AG_VL_CFLAGS"):
        cmd += ["-CFLAGS", os.environ["AG_VL_CFLAGS"]]
    if os.environ.get("AG_COVERAGE"):
        cmd += ["--coverage-line", "--coverage-user", str(ROOT / "dv/coverage/coverage.vlt")]
    # A binary is reused only when it was built with the same command from the
    # same sources, the C files of the bench included. The compile jobs are not
    # part of the command, so runners with other job counts share the binary.
    with lock_table.setdefault(bench, threading.Lock()):
        recipe = "\n".join(cmd + [source_digest(c_files)]) + "\n"
        if binary.exists() and stamp.exists() and stamp.read_text() == recipe:
            return binary, ""
        (build / "c").mkdir(parents=True, exist_ok=True)
        for source, obj in zip(c_files, objects):
            # C sources are compiled as C, so DPI names keep C linkage
            proc = subprocess.run(["gcc", "-O2", "-c", source, "-o", str(obj),
                                   f"-I{include}/include", f"-I{include}/include/vltstd",
                                   f"-I{ROOT}/sw", f"-I{ROOT}/dv/c"],
                                  capture_output=True, text=True)
            if proc.returncode != 0:
                return None, proc.stdout + proc.stderr

        # Verilator's make does not relink for a changed object alone
        binary.unlink(missing_ok=True)
        stamp.unlink(missing_ok=True)
        proc = subprocess.run(cmd + ["-j", str(build_jobs)], capture_output=True, text=True)
        if proc.returncode != 0 or not binary.exists():
            return None, proc.stdout + proc.stderr
        stamp.write_text(recipe)
        return binary, proc.stdout[-2000:]


def run_one(test, options, lock_table, queue):
    name = test["name"]
    bench = test["bench"]
    log_dir = options.build / "logs"
    log_dir.mkdir(parents=True, exist_ok=True)
    log = log_dir / f"{name}.log"
    start = time.time()
    ran = True
    try:
        if bench == "python":
            cmd = [sys.executable] + [expand(word) for word in test["args"]]
            proc = subprocess.run(cmd, capture_output=True, text=True,
                                  timeout=options.timeout, cwd=ROOT, env=untokened_env())
            output = proc.stdout + proc.stderr
            passed = proc.returncode == 0 and f"PASS {name}" in output
        else:
            build = options.build / options.sim / bench.replace("/", "_")
            top, dut, filelist, c_files = bench_files(bench, build)
            args = test["args"]
            if options.seed is not None:
                args = [a for a in args if not a.startswith("+SEED=")]
                args.append(f"+SEED={options.seed}")
            seed = seed_of(args)
            if options.sim == "verilator":
                binary, text = verilator_build(bench, top, filelist, c_files,
                                               build, lock_table, options.build_jobs)
                queue.built(bench)
                if binary is None:
                    log.write_text(text)
                    return name, False, False, time.time() - start, "build failed"
                run_dir = build / f"run_{name}"
                run_dir.mkdir(exist_ok=True)
                cmd = [str(binary), f"+verilator+seed+{int(seed) + 1}",
                       "+verilator+rand+reset+2"] + args
                proc = subprocess.run(cmd, capture_output=True, text=True,
                                      timeout=options.timeout, cwd=run_dir)
            else:
                template = os.environ.get("AG_SIM_CMD")
                if not template:
                    raise RuntimeError("AG_SIM_CMD is not set (see tools/)")
                cmd = shlex.split(template.format(
                    filelist=filelist, top=top, seed=seed))
                cmd += c_files
                # Random start state of the unit under test, where the bench names it
                random_start = os.environ.get("AG_SIM_RANDOM")
                if random_start and dut:
                    cmd += shlex.split(random_start.format(seed=seed, dut=dut))
                cmd += args
                run_dir = build / f"run_{name}"
                run_dir.mkdir(exist_ok=True)
                proc = subprocess.run(cmd, capture_output=True, text=True,
                                      timeout=options.timeout, cwd=run_dir)
            output = proc.stdout + proc.stderr
            failed_line = re.search(r"^\s*(%?Error|FAIL|Fatal|%Fatal)", output,
                                    re.MULTILINE)
            passed = (proc.returncode == 0 and f"PASS {test_of(name, args)}" in output
                      and not failed_line)
            # The simulator reports a compile or elaboration error as FILE:LINE: error
            ran = not re.search(r"^\S+:\d+: error:", output, re.MULTILINE)
        log.write_text(" ".join(map(str, cmd)) + "\n" + output)
        reason = "" if passed else last_error(output)
    except subprocess.TimeoutExpired:
        passed, ran, reason = False, False, f"time-out after {options.timeout} s"
        log.write_text(reason + "\n")
    except (OSError, ValueError, RuntimeError) as error:
        passed, ran, reason = False, False, str(error)
        log.write_text(reason + "\n")
    return name, passed, ran, time.time() - start, reason


def last_error(output):
    for line in output.splitlines():
        if re.search(r"error|fail|fatal", line, re.IGNORECASE):
            return line.strip()[:160]
    lines = output.strip().splitlines()
    return lines[-1][:160] if lines else "no output"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--sim", default="default", choices=["default", "verilator"])
    parser.add_argument("--test", help="run only this test (or a regular expression)")
    parser.add_argument("--seed", help="override the seed of the selected tests")
    parser.add_argument("--list", default=str(ROOT / "dv/tests/tests.list"))
    parser.add_argument("--known", default=str(ROOT / "dv/tests/known_issues.list"))
    parser.add_argument("--build", default=str(ROOT / "build/tests"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--build-jobs", type=int, default=usable_cores(),
                        help="compile jobs of one Verilator build")
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--stop-on-fail", action="store_true",
                        help="run no further test once one has failed")
    parser.add_argument("--order", default="longest", choices=["longest", "list"],
                        help="longest recorded test first, or the order of the list")
    parser.add_argument("--durations", default=str(ROOT / "dv/tests/durations.tsv"))
    parser.add_argument("--record-durations", metavar="LOG",
                        help="write the durations file from the printed results of a full run")
    parser.add_argument("--results",
                        help="write each test's verdict, seed and seconds to this file")
    options = parser.parse_args()
    options.build = Path(options.build).resolve()
    os.environ["AG_ROOT"] = str(ROOT)
    if options.record_durations:
        record_durations(options.record_durations, Path(options.durations))
        return

    tests = read_list(Path(options.list))
    if options.test:
        tests = [t for t in tests
                 if t["name"] == options.test or re.fullmatch(options.test, t["name"])]
        if not tests:
            sys.exit(f"no test matches {options.test}")
    known = read_known(Path(options.known), options.sim)
    durations = read_durations(Path(options.durations))
    queue = Queue(tests, durations, options.sim, options.order == "longest")
    tokens = JobTokens()
    lock_table = {}

    results = []
    stop = threading.Event()
    print_lock = threading.Lock()

    # A job waits for a slot only once it holds a test, so that no slot idles
    # while its job waits for a build
    def worker():
        while not stop.is_set():
            test = queue.take()
            if test is None:
                return
            token = tokens.take()
            try:
                if stop.is_set():
                    return
                name, passed, ran, seconds, reason = run_one(test, options, lock_table, queue)
            finally:
                tokens.give(token)
                queue.built(test["bench"])
            if options.stop_on_fail and not passed:
                stop.set()
            # A known issue must still reach its verdict: a test that did not
            # build or run fails whether it is listed or not
            tag = "PASS" if passed else ("KNOWN" if name in known and ran else "FAIL")
            note = "" if passed else f"  {reason}" + ("" if ran else " (did not run)")
            with print_lock:
                print(f"{tag:5} {name:36} {seconds:7.1f} s{note}", flush=True)
                results.append((name, passed, ran, seconds))

    with ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for future in [pool.submit(worker) for _ in range(options.jobs)]:
            future.result()

    if options.results:
        seeds = {test["name"]: options.seed or seed_of(test["args"]) for test in tests}
        Path(options.results).write_text("".join(
            f"{name}\t{'PASS' if passed else 'FAIL'}\t{seeds[name]}\t{seconds:.1f}\n"
            for name, passed, _, seconds in results))

    failed = [n for n, p, r, _ in results if not p and (n not in known or not r)]
    known_failed = [n for n, p, r, _ in results if not p and n in known and r]
    fixed = [n for n, p, _, _ in results if p and n in known]
    for name in known_failed:
        print(f"known issue: {name}: {known[name]}")
    for name in fixed:
        print(f"note: {name} is listed as a known issue but passed")
    passed = sum(1 for _, p, _, _ in results if p)
    print(f"{len(known_failed)} known failures listed in dv/tests/known_issues.list")
    print(f"{passed} passed, {len(failed)} failed")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
