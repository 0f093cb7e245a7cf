#!/usr/bin/env python3
"""Compensator frequency response against freqz of its programmed coefficients."""

import argparse
import math
import os
import subprocess
import sys
from pathlib import Path

try:
    import numpy as np
    from scipy import signal
except ImportError as error:
    sys.exit(f"FAIL comp_freq: numpy and SciPy are needed ({error})")

ROOT = Path(__file__).resolve().parents[2]
NAME = "comp_freq"
DRIVE_TEST = "comp_freq_drive"
A_FRAC = 20
DUTY_SHIFT = 6
SETTLE_UPDATES = 64


def fail(message):
    print(f"FAIL {NAME}: {message}")
    sys.exit(1)


def run_drive(build, sim, seed):
    """Runs the drive test through the test runner into a private list."""
    build = build.resolve()
    build.mkdir(parents=True, exist_ok=True)
    trace = build / "comp_freq_trace.txt"
    if trace.exists():
        trace.unlink()
    listing = build / "comp_freq.list"
    listing.write_text(f"{DRIVE_TEST} dv/tb +TEST={DRIVE_TEST} +SEED={seed} "
                       f"+FREQ_OUT={trace}\n")
    cmd = [sys.executable, str(ROOT / "dv/scripts/run_tests.py"), "--list", str(listing),
           "--build", str(build / "run"), "--known", str(build / "none.list"),
           "--sim", sim]
    proc = subprocess.run(cmd, capture_output=True, text=True, cwd=ROOT)
    print(proc.stdout, end="")
    if proc.returncode != 0:
        fail(f"{DRIVE_TEST} did not pass (logs in {build / 'run' / 'logs'})")
    return trace


def read_trace(path):
    if not path.exists():
        fail(f"trace {path} is missing; it is written by the {DRIVE_TEST} test")
    rate = None
    coef = None
    tones = {}
    rows = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        try:
            if words[0] == "rate":
                rate = int(words[1])
            elif words[0] == "coef":
                coef = [int(w) for w in words[1:8]]
            elif words[0] == "tone":
                tones[int(words[1])] = (float(words[2]), float(words[3]))
            elif words[0] == "u":
                rows.setdefault(int(words[1]), []).append(
                    (int(words[2]), int(words[3]), int(words[4])))
        except (IndexError, ValueError):
            fail(f"{path}:{number}: cannot read '{line.strip()}'")
    if rate is None or coef is None or not tones:
        fail(f"{path} has no rate, coefficient or tone line")
    return rate, coef, tones, rows


def fit_tone(samples, values, omega):
    """Least-squares phasor of one tone over an offset and a slow drift."""
    t = np.asarray(samples, dtype=float)
    t0 = t - t.mean()
    basis = np.column_stack([np.cos(omega * t), np.sin(omega * t),
                             np.ones_like(t), t0 / max(1.0, np.ptp(t))])
    solution, *_ = np.linalg.lstsq(basis, np.asarray(values, dtype=float), rcond=None)
    residual = np.asarray(values, dtype=float) - basis @ solution
    return complex(solution[0], -solution[1]), float(np.std(residual))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--samples", help="trace written by the drive test")
    parser.add_argument("--run", action="store_true", help="run the drive test first")
    parser.add_argument("--build", default=str(ROOT / "build/tests/comp_freq"))
    parser.add_argument("--sim", default=os.environ.get("AG_SIM", "default"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--gain-tol-db", type=float, default=0.5)
    parser.add_argument("--phase-tol-deg", type=float, default=5.0)
    parser.add_argument("--min-response", type=float, default=100.0,
                        help="duty LSB a tone must move to be judged")
    parser.add_argument("--min-tones", type=int, default=4)
    options = parser.parse_args()

    if options.run:
        trace = run_drive(Path(options.build), options.sim, options.seed)
    elif options.samples:
        trace = Path(options.samples)
    else:
        fail("give --samples FILE or --run")

    rate, coef, tones, rows = read_trace(trace)
    ratio = 1 << rate
    numerator = np.array(coef[:4], dtype=float) / (1 << DUTY_SHIFT)
    denominator = np.concatenate([[1.0], np.array(coef[4:], dtype=float) / (1 << A_FRAC)])

    print(f"{'tone':>4} {'cyc/update':>11} {'updates':>8} {'resp LSB':>9} "
          f"{'gain dB':>8} {'freqz dB':>9} {'phase':>8} {'freqz':>8} {'verdict':>8}")
    judged = 0
    errors = 0
    for tone, (omega_sample, amplitude) in sorted(tones.items()):
        data = rows.get(tone, [])[SETTLE_UPDATES:]
        if len(data) < 16:
            print(f"{tone:4d} too few updates ({len(data)})")
            errors += 1
            continue
        samples = [row[0] for row in data]
        error_phasor, _ = fit_tone(samples, [row[1] for row in data], omega_sample)
        duty_phasor, noise = fit_tone(samples, [row[2] for row in data], omega_sample)
        omega_update = omega_sample * ratio
        _, expected = signal.freqz(numerator, denominator, worN=[omega_update])
        measured = duty_phasor / error_phasor
        gain_db = 20 * math.log10(abs(measured))
        expected_db = 20 * math.log10(abs(expected[0]))
        phase = math.degrees(np.angle(measured))
        expected_phase = math.degrees(np.angle(expected[0]))
        phase_error = (phase - expected_phase + 180.0) % 360.0 - 180.0
        response = abs(duty_phasor)
        if response < options.min_response:
            verdict = "small"
        elif (abs(gain_db - expected_db) <= options.gain_tol_db
              and abs(phase_error) <= options.phase_tol_deg):
            verdict = "ok"
            judged += 1
        else:
            verdict = "MISS"
            judged += 1
            errors += 1
        print(f"{tone:4d} {omega_update / (2 * math.pi):11.5f} {len(data):8d} "
              f"{response:9.1f} {gain_db:8.2f} {expected_db:9.2f} {phase:8.1f} "
              f"{expected_phase:8.1f} {verdict:>8}")

    if judged < options.min_tones:
        fail(f"only {judged} tones were large enough to judge, {options.min_tones} needed")
    if errors:
        fail(f"{errors} tones outside {options.gain_tol_db} dB or "
             f"{options.phase_tol_deg} degrees")
    print(f"PASS {NAME}")


if __name__ == "__main__":
    main()
