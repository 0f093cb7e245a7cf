#!/usr/bin/env python3
"""Output excursion of a full-scale outlier pair through the compensator's error step limit."""

import argparse
import sys

try:
    import numpy as np
except ImportError as error:
    sys.exit(f"comp_outlier: numpy is needed ({error})")

# Default plant, reset bank, R = 4
B = np.array([7082, -6838, -7080, 6840], dtype=np.int64)
A = np.array([-1573652, 355906, 169170], dtype=np.int64)  # a1, a2, a3 in Q3.20
VIN = 12.0
L_PHASE = 120e-9
C_OUT = 1000e-6
ESR = 0.3e-3
PHASES = 8
CLOCK_S = 3e-9
PERIOD = 333  # clocks at 1 MHz
STROBE = 8  # clocks between voltage samples
DELAY = 26  # strobe to a duty that a carrier start can take
RATE = 2
VREF = 2000
DUTY_MIN = 0
DUTY_MAX = 0x8000
LOAD_A = 40.0
LSB_V = 0.5e-3


def run(inject_at, step, outlier_code, settle, after):
    """Runs one scenario per entry of inject_at (strobe index of the pair, -1 for none)."""
    runs = len(inject_at)
    total = settle + after
    duty0 = int(65536 * 1.0 / VIN)
    current = np.full((runs, PHASES), LOAD_A / PHASES)
    v_cap = np.full(runs, 1.0)
    u_hist = np.full((runs, 3), duty0 << 6, dtype=np.int64)
    e_hist = np.zeros((runs, 4), dtype=np.int64)
    duty_now = np.full(runs, duty0, dtype=np.int64)
    latched = np.full((runs, PHASES), float(duty0))
    pending = []
    total_sum = np.zeros(runs, dtype=np.int64)
    count = np.zeros(runs, dtype=np.int64)
    limited = np.full(runs, -1, dtype=np.int64)
    suspect_next = np.zeros(runs, dtype=bool)
    offsets = np.array([(k * PERIOD) // PHASES for k in range(PHASES)])
    trace = np.zeros((total, runs))
    strobe = 0

    for clock in range(total):
        while pending and pending[0][0] == clock:
            duty_now = pending.pop(0)[1]

        # Carrier starts
        position = (clock - offsets) % PERIOD
        for phase in np.nonzero(position == 0)[0]:
            latched[:, phase] = duty_now

        # Stage over one clock, the high side on for part of it
        on_time = latched / 65536.0 * PERIOD
        fraction = np.clip(on_time - position[None, :], 0.0, 1.0)
        vout = v_cap + ESR * (current.sum(1) - LOAD_A)
        current += (VIN * fraction - vout[:, None]) * CLOCK_S / L_PHASE
        total_current = current.sum(1)
        v_cap += (total_current - LOAD_A) * CLOCK_S / C_OUT
        vout = v_cap + ESR * (total_current - LOAD_A)
        trace[clock] = vout
        if clock % STROBE != 0:
            continue

        # Sample, the pair's first code valid and its second suspect
        code = np.clip(np.round(vout / LSB_V), 0, 4095).astype(np.int64)
        valid = ~suspect_next
        hit = inject_at == strobe
        code = np.where(hit, outlier_code, code)
        suspect_next = hit
        strobe += 1

        # Error step limit
        if step > 0:
            taken = np.where(limited < 0, code, np.clip(code, limited - step, limited + step))
        else:
            taken = code
        limited = np.where(valid, taken, limited)

        # Average and update
        total_sum = np.where(valid, total_sum + taken, total_sum)
        count = np.where(valid, count + 1, count)
        last = valid & (count == (1 << RATE))
        if not last.any():
            continue
        error = VREF - (total_sum >> RATE)
        e_new = np.where(last[:, None], np.column_stack([error, e_hist[:, :3]]), e_hist)
        acc = (e_new * B[None, :]).sum(1) * (1 << 20) - (u_hist * A[None, :]).sum(1)
        u_new = np.clip(acc >> 20, DUTY_MIN << 6, DUTY_MAX << 6)
        u_hist = np.where(last[:, None], np.column_stack([u_new, u_hist[:, :2]]), u_hist)
        e_hist = e_new
        previous = pending[-1][1] if pending else duty_now
        pending.append((clock + DELAY, np.where(last, u_new >> 6, previous)))
        total_sum = np.where(last, 0, total_sum)
        count = np.where(last, 0, count)

    return trace


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--step", type=int, default=32, help="COMP_STEP.STEP, 0 is off")
    parser.add_argument("--instants", type=int, default=336, help="successive samples tried")
    parser.add_argument("--code", type=int, default=0, help="code of the pair")
    args = parser.parse_args()

    settle = 60000
    first = settle // STROBE + 10
    inject_at = np.array([-1] + [first + index for index in range(args.instants)])
    trace = run(inject_at, args.step, args.code, settle, 20000)
    deviation = trace[settle:, 1:] - trace[settle:, :1]
    excursion = np.abs(deviation).max(0)
    worst = int(excursion.argmax())
    print(f"step {args.step}, pair at code {args.code}, {args.instants} instants")
    print(f"excursion {1e3 * excursion.min():.3f} to {1e3 * excursion.max():.3f} mV, "
          f"worst at instant {worst} ({1e3 * deviation[:, worst].max():+.3f} / "
          f"{1e3 * deviation[:, worst].min():+.3f} mV)")


if __name__ == "__main__":
    main()
