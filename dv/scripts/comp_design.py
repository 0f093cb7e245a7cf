#!/usr/bin/env python3
import argparse
import itertools
import math
import sys
from dataclasses import dataclass
from pathlib import Path

import numpy as np
from scipy import linalg, signal

CLOCK_HZ = 333.33e6
STROBE_CLOCKS = 8
VOLT_PER_LSB = 0.5e-3
HIST_FRAC = 22  # u history is Q2.22 duty
COEF_FRAC = 20  # a_i are Q3.20
COEF_BITS = 24
PM_MIN_DEG = 45.0
PM_TARGET_DEG = 50.0
GM_MIN_DB = 10.0
ZERO_RATIOS = (0.7, 1.0, 0.5)  # zeros relative to the LC resonance, first wins a tie


@dataclass
class Plant:
    l_nh: float = 120.0
    phases: int = 8
    c_uf: float = 1000.0
    esr_uohm: float = 300.0
    vin: float = 12.0
    vout: float = 1.0
    fsw: float = 1.0e6
    rate_log2: int = 2

    @property
    def l_eff(self):
        return self.l_nh * 1e-9 / self.phases

    @property
    def cap(self):
        return self.c_uf * 1e-6

    @property
    def esr(self):
        return self.esr_uohm * 1e-6

    @property
    def control_period(self):
        return (1 << self.rate_log2) * STROBE_CLOCKS / CLOCK_HZ

    @property
    def f_lc(self):
        return 1.0 / (2 * math.pi * math.sqrt(self.l_eff * self.cap))

    @property
    def f_esr(self):
        return 1.0 / (2 * math.pi * self.esr * self.cap)


# PLANT

def plant_state_space(plant):
    """Averaged buck with states (inductor current, capacitor voltage), inputs (duty, load)."""
    l, c, r = plant.l_eff, plant.cap, plant.esr
    a = np.array([[-r / l, -1.0 / l], [1.0 / c, 0.0]])
    b = np.array([[plant.vin / l, r / l], [0.0, -1.0 / c]])
    out = np.array([[r, 1.0]])
    feed = np.array([[0.0, -r]])
    return a, b, out, feed


def held_input_integral(a, b, time):
    """Integral of expm(a t) b over [0, time]."""
    n, m = b.shape
    big = np.zeros((n + m, n + m))
    big[:n, :n] = a * time
    big[:n, n:] = b * time
    return linalg.expm(big)[:n, n:]


def discrete_plant(plant, delay_periods):
    """
    Plant sampled at the control rate with the duty held and delayed by
    delay_periods: x[k+1] = phi x + g_early u[k-l] + g_late u[k-l+1] + g_load w[k].
    """
    a, b, out, feed = plant_state_space(plant)
    period = plant.control_period
    lag = math.ceil(delay_periods - 1e-12)
    frac = lag - delay_periods
    phi = linalg.expm(a * period)
    duty_b = b[:, :1]
    g_early = linalg.expm(a * frac * period) @ held_input_integral(a, duty_b, (1 - frac) * period)
    g_late = held_input_integral(a, duty_b, frac * period)
    g_load = held_input_integral(a, b[:, 1:], period)
    return phi, g_early, g_late, g_load, lag, out, feed


def modulator_delay(plant):
    """Half the spacing of phase updates, in control periods."""
    return 0.5 / (plant.phases * plant.fsw) / plant.control_period


# COMPENSATOR

def type3_analog(plant, zero_ratio):
    """Integrator, two zeros near the LC resonance, poles at the ESR zero and near Nyquist."""
    wz = 2 * math.pi * plant.f_lc * zero_ratio
    wp1 = 2 * math.pi * plant.f_esr
    wp2 = 2 * math.pi * 0.5 / plant.control_period
    num = np.polymul([1 / wz, 1.0], [1 / wz, 1.0])
    den = np.polymul([1.0, 0.0], np.polymul([1 / wp1, 1.0], [1 / wp2, 1.0]))
    return num, den


def bilinear_prewarped(num, den, period, f_warp):
    w = 2 * math.pi * f_warp
    fs = w / (2 * math.tan(w * period / 2))
    return signal.bilinear(num, den, fs=fs)


def round_keeping_sum(values, total):
    """Round each value so that the integers add up to total, moving the closest calls."""
    rounded = [int(round(v)) for v in values]
    while sum(rounded) != total:
        step = 1 if sum(rounded) < total else -1
        residual = [(v - r) * step for v, r in zip(values, rounded)]
        i = int(np.argmax(residual))
        rounded[i] += step
    return rounded


def to_registers(bz, az):
    """
    Duty per volt into b_i (u LSB per e LSB) and a_i (Q3.20). The b_i keep
    the integrator gain (their sum) and the a_i keep the pole at z = 1.
    """
    bz = np.asarray(bz) / az[0]
    az = np.asarray(az) / az[0]
    b_real = bz * VOLT_PER_LSB * (1 << HIST_FRAC)
    a_real = az[1:] * (1 << COEF_FRAC)
    b = round_keeping_sum(b_real, int(round(b_real.sum())))
    a = round_keeping_sum(a_real, int(round(a_real.sum())))
    limit = 1 << (COEF_BITS - 1)
    for v in b + a:
        if not -limit <= v < limit:
            raise ValueError(f"coefficient {v} does not fit {COEF_BITS} bits")
    return b, a


def from_registers(b, a):
    """Registers back to a transfer function in duty per volt."""
    scale = 1.0 / (VOLT_PER_LSB * (1 << HIST_FRAC))
    bz = np.array(b, dtype=float) * scale
    az = np.concatenate(([1.0], np.array(a, dtype=float) / (1 << COEF_FRAC)))
    return bz, az


# LOOP ANALYSIS

def loop_response(plant, bz, az, delay_periods, freqs):
    phi, g_early, g_late, _, lag, out, _ = discrete_plant(plant, delay_periods)
    z = np.exp(1j * 2 * math.pi * np.asarray(freqs, dtype=float) * plant.control_period)
    eye = np.eye(phi.shape[0])
    drive = g_early[None, :, 0] * z[:, None] ** (-lag) + g_late[None, :, 0] * z[:, None] ** (1 - lag)
    states = np.linalg.solve(z[:, None, None] * eye[None] - phi[None], drive[:, :, None])
    p = (out[0][None, :] * states[:, :, 0]).sum(axis=1)
    c = np.polyval(bz[::-1], 1 / z) / np.polyval(az[::-1], 1 / z)
    return c * p


def margins(plant, bz, az, delay_periods):
    nyquist = 0.5 / plant.control_period
    freqs = np.logspace(math.log10(plant.f_lc / 20), math.log10(nyquist * 0.999), 2000)
    resp = loop_response(plant, bz, az, delay_periods, freqs)
    mag = np.abs(resp)
    phase = np.unwrap(np.angle(resp))
    cross = np.where((mag[:-1] >= 1.0) & (mag[1:] < 1.0))[0]
    if len(cross) == 0:
        return None, None, None
    i = cross[-1]
    f_cross = freqs[i]
    pm = math.degrees(phase[i]) % 360.0 - 180.0
    after = np.where(freqs > f_cross)[0]
    gm_db = math.inf
    for j in after[:-1]:
        if (math.degrees(phase[j]) + 180) % 360 > 180 >= (math.degrees(phase[j + 1]) + 180) % 360 - 1e-9:
            gm_db = min(gm_db, -20 * math.log10(mag[j]))
    return f_cross, pm, gm_db


def closed_loop_poles(plant, bz, az, delay_periods):
    """Poles of the sampled loop built as one state space."""
    phi, g_early, g_late, _, lag, out, _ = discrete_plant(plant, delay_periods)
    n = phi.shape[0]
    order = len(az) - 1
    nb = len(bz) - 1
    # state: plant x, past duties u[k-1..k-lag], past errors e[k-1..k-nb],
    # past controller outputs u[k-1..k-order] share the duty line
    hist = max(lag, order)
    size = n + hist + nb
    m = np.zeros((size, size))
    # u[k] = sum b_i e[k-i] - sum a_i u[k-i], e[k] = -y[k] = -out x[k]
    u_row = np.zeros(size)
    u_row[:n] = -bz[0] * out[0]
    for i in range(1, order + 1):
        u_row[n + i - 1] -= az[i]
    for i in range(1, nb + 1):
        u_row[n + hist + i - 1] += bz[i]
    # plant
    m[:n, :n] = phi
    m[:n, :] += np.outer(g_late[:, 0], u_row if lag == 1 else np.eye(size)[n + lag - 2])
    m[:n, n + lag - 1] += g_early[:, 0]
    # duty line
    m[n] = u_row
    for i in range(1, hist):
        m[n + i, n + i - 1] = 1.0
    # error line
    m[n + hist, :n] = -out[0]
    for i in range(1, nb):
        m[n + hist + i, n + hist + i - 1] = 1.0
    return np.linalg.eigvals(m)


def simulate_load_step(plant, b, a, delay_periods, step_amps, vref_code, periods=600):
    """Interface arithmetic in integers against the sampled plant."""
    phi, g_early, g_late, g_load, lag, out, feed = discrete_plant(plant, delay_periods)
    duty_nom = plant.vout / plant.vin
    x = np.array([0.0, plant.vout])
    u_hist = [int(duty_nom * (1 << HIST_FRAC))] * max(3, lag + 1)
    e_hist = [0, 0, 0, 0]
    lo, hi = 0, 0xFFFF << 6
    volts = []
    for k in range(periods):
        load = step_amps if k >= periods // 4 else 0.0
        v = (out @ x + feed[0, 1] * load)[0]
        volts.append(v)
        code = min(max(int(round(v / VOLT_PER_LSB)), 0), 4095)
        e_hist = [vref_code - code] + e_hist[:3]
        acc = sum(bi * ei for bi, ei in zip(b, e_hist)) << COEF_FRAC
        acc -= sum(ai * ui for ai, ui in zip(a, u_hist[:3]))
        u = min(max(acc >> COEF_FRAC, lo), hi)
        u_hist = [u] + u_hist[:-1]
        duty = [uu / (1 << HIST_FRAC) for uu in u_hist]
        x = phi @ x + g_early[:, 0] * duty[lag] + g_late[:, 0] * duty[lag - 1] + g_load[:, 0] * load
    return np.array(volts)


# DESIGN

def design(plant, delay_periods=None, fixed_cross=None):
    if delay_periods is None:
        delay_periods = 1.5 + modulator_delay(plant)
    best = None
    nyquist = 0.5 / plant.control_period
    top = min(plant.fsw / 4, nyquist / 4)
    guesses = [fixed_cross] if fixed_cross else np.geomspace(plant.f_lc * 1.3, top, 20)
    for zero_ratio, f_cross in itertools.product(ZERO_RATIOS, guesses):
        num, den = type3_analog(plant, zero_ratio)
        bz, az = bilinear_prewarped(num, den, plant.control_period, f_cross)
        gain = 1.0 / abs(loop_response(plant, bz, az, delay_periods, [f_cross])[0])
        try:
            b, a = to_registers(bz * gain, az)
        except ValueError:
            continue
        qb, qa = from_registers(b, a)
        fc, pm, gm = margins(plant, qb, qa, delay_periods)
        if pm is None:
            continue
        poles = closed_loop_poles(plant, qb, qa, delay_periods)
        stable = np.max(np.abs(poles)) < 1.0
        row = dict(b=b, a=a, f_cross=fc, pm=pm, gm=gm, stable=stable, delay=delay_periods,
                   radius=float(np.max(np.abs(poles))), zero_ratio=zero_ratio)
        good = stable and pm >= PM_TARGET_DEG and gm >= GM_MIN_DB
        if best is None or (good and (not best["good"] or fc > best["f_cross"])) or \
                (not good and not best["good"] and pm > best["pm"]):
            row["good"] = good
            best = row
    return best


def hex24(v):
    return f"{v & 0xFFFFFF:06X}"


def describe(plant, row):
    names = ["b0", "b1", "b2", "b3", "a1", "a2", "a3"]
    lines = [f"plant: {plant.phases} x {plant.l_nh:g} nH, {plant.c_uf:g} uF, "
             f"{plant.esr_uohm:g} uOhm, {plant.vin:g} V in, {plant.vout:g} V out, "
             f"{plant.fsw / 1e6:g} MHz, R = {1 << plant.rate_log2}",
             f"LC resonance {plant.f_lc / 1e3:.1f} kHz, zeros at {row['zero_ratio']:g} of it, "
             f"ESR zero {plant.f_esr / 1e3:.1f} kHz, "
             f"loop delay {row['delay']:.2f} control periods",
             f"crossover {row['f_cross'] / 1e3:.1f} kHz, phase margin {row['pm']:.1f} deg, "
             f"gain margin {row['gm']:.1f} dB, largest closed-loop pole {row['radius']:.4f}"]
    for name, v in zip(names, row["b"] + row["a"]):
        lines.append(f"  {name:3s} {v:9d}  0x{hex24(v)}")
    return "\n".join(lines)


def operating_points():
    for phases, fsw, vin, vout in itertools.product((1, 4, 8), (0.5e6, 1.0e6, 2.0e6), (5.0, 12.0),
                                                    (0.5, 1.0, 1.5)):
        yield Plant(phases=phases, fsw=fsw, vin=vin, vout=vout)


def write_table(path, default_plant, default_row):
    lines = ["# Generated by dv/scripts/comp_design.py, do not edit.",
             "# Coefficients are 24-bit register values in hex, in the order b0 b1 b2 b3 a1 a2 a3.",
             "# phases fsw_khz vin_mv vout_mv rate_log2 b0 b1 b2 b3 a1 a2 a3 fc_khz pm_deg gm_db"]

    def row_text(plant, row):
        coefs = " ".join(hex24(v) for v in row["b"] + row["a"])
        return (f"{plant.phases} {plant.fsw / 1e3:.0f} {plant.vin * 1e3:.0f} "
                f"{plant.vout * 1e3:.0f} {plant.rate_log2} {coefs} {row['f_cross'] / 1e3:.1f} "
                f"{row['pm']:.1f} {row['gm']:.1f}")

    lines.append("# default bank")
    lines.append(row_text(default_plant, default_row))
    lines.append("# operating points")
    failures = []
    for plant in operating_points():
        row = design(plant)
        if row is None or not row["stable"] or row["pm"] < PM_MIN_DEG:
            failures.append(plant)
            continue
        lines.append(row_text(plant, row))
    path.write_text("\n".join(lines) + "\n")
    return failures


def main():
    parser = argparse.ArgumentParser(
        description="Type-III compensator design for the Argentite-PWM linear loop.")
    parser.add_argument("--l-nh", type=float, default=120.0, help="inductance per phase")
    parser.add_argument("--phases", type=int, default=8)
    parser.add_argument("--c-uf", type=float, default=1000.0)
    parser.add_argument("--esr-uohm", type=float, default=300.0)
    parser.add_argument("--vin", type=float, default=12.0, help="input voltage in V")
    parser.add_argument("--vout", type=float, default=1.0, help="output voltage in V")
    parser.add_argument("--fsw", type=float, default=1.0e6, help="switching frequency in Hz")
    parser.add_argument("--rate-log2", type=int, default=2, help="control rate divider, R = 2^N")
    parser.add_argument("--delay", type=float, default=None,
                        help="loop delay in control periods (default 1.5 plus the modulator)")
    parser.add_argument("--cross", type=float, default=None, help="force a crossover in Hz")
    parser.add_argument("--table", type=Path, default=None,
                        help="also write the default bank and the operating-point table here")
    args = parser.parse_args()

    plant = Plant(l_nh=args.l_nh, phases=args.phases, c_uf=args.c_uf, esr_uohm=args.esr_uohm,
                  vin=args.vin, vout=args.vout, fsw=args.fsw, rate_log2=args.rate_log2)
    row = design(plant, args.delay, args.cross)
    if row is None:
        print("no design found", file=sys.stderr)
        return 1
    print(describe(plant, row))

    volts = simulate_load_step(plant, row["b"], row["a"], row["delay"], 50.0,
                               int(round(plant.vout / VOLT_PER_LSB)))
    tail = volts[-100:]
    print(f"50 A load step: lowest {volts.min() * 1e3:.1f} mV, "
          f"final {tail.mean() * 1e3:.2f} mV (ripple {np.ptp(tail) * 1e3:.2f} mV)")

    ok = row["stable"] and row["pm"] >= PM_MIN_DEG and \
        abs(tail.mean() - plant.vout) < 2 * VOLT_PER_LSB
    if args.table:
        failures = write_table(args.table, plant, row)
        for bad in failures:
            print(f"no stable design with {PM_MIN_DEG:g} deg at {bad}", file=sys.stderr)
        ok = ok and not failures
    print("loop check " + ("passed" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
