#!/usr/bin/env python3
import argparse
import heapq
import itertools
import math
import random
import sys
from dataclasses import dataclass, replace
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
RATES_LOG2 = (2, 3, 4)  # first wins a tie
RESET_RATE_LOG2 = 2  # COMP_CFG.RATE after reset, used by the default bank
LATENCY_CLOCKS = 24  # strobe to the duty that a carrier start can latch
PIPELINE_CLOCKS = 29  # the latency with margin, for the loop delay
INTEGRATOR_TOLERANCE = 0.15
CROSS_TIE = 0.95  # a later structure must beat the crossover by more than 5%
CROSS_STEPS = 30

# switching check
RATED_PHASE_AMPS = 25.0
LOAD_SHARE = 0.4
SOFT_START_SHARE = 0.25  # of the rated current, charges the capacitor
SOFT_START_MAX = 20e3  # volts per second
NOISE_LSB = 2.0
DEAD_TICKS = 4
DIODE_V = 0.7
DCR_OHM = 0.2e-3
SIM_SEEDS = (1, 2, 3)
SIM_SETTLE = 80e-6  # from the end of the soft start, when the load is applied
SIM_WINDOW = 20e-6
DUTY_SPREAD_MAX = 0.02  # duty p-p from the switching ripple alone
ADDED_RIPPLE_MAX = 0.005  # of vout, p-p above the ripple of the stage
ERROR_MAX = 1.5e-3
RIPPLE_DUTY_MAX = 0.015  # estimate at the ripple frequency, screens the candidates

# second tier, for points where no design passes the checks above: only the
# limits of the closed-loop steady-state tests, after a longer settling time
TEST_SETTLE = 240e-6
TEST_ERROR_MAX = 3e-3
TEST_RIPPLE_MAX = 0.01  # of vout, p-p including the ripple of the stage
TEST_TRIALS = 6
# With one phase the second tier also tries a second pole this far below the
# switching frequency. Duty updates are not locked to the period, so the ripple
# left in the duty is latched at a drifting phase and adds output ripple.
TEST_POLE_RATIO = 3.0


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
    """
    A trailing-edge modulator that latches the duty at its carrier start acts
    as a delay of D / fsw, in control periods.
    """
    return plant.vout / plant.vin / plant.fsw / plant.control_period


def loop_delay(plant):
    """Pipeline, the group delay of the R-sample average and the modulator, in control periods."""
    average = ((1 << plant.rate_log2) - 1) / 2 * STROBE_CLOCKS
    return (PIPELINE_CLOCKS + average) / CLOCK_HZ / plant.control_period + modulator_delay(plant)


# COMPENSATOR

def type3_analog(plant, zero_ratio, pole_hz):
    """Integrator, two zeros near the LC resonance, poles at the ESR zero and at pole_hz."""
    wz = 2 * math.pi * plant.f_lc * zero_ratio
    wp1 = 2 * math.pi * plant.f_esr
    wp2 = 2 * math.pi * pole_hz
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


# SWITCHED STAGE

class Stage:
    """Summed phase current and capacitor voltage, stepped exactly between switch-node edges."""

    def __init__(self, plant, load):
        self.plant = plant
        self.load = load
        n = plant.phases
        l, c, r = plant.l_nh * 1e-9, plant.cap, plant.esr
        self.a = np.array([[-(DCR_OHM + n * r) / l, -n / l], [1.0 / c, 0.0]])
        self.b = np.array([[1.0 / l, n * r / l], [0.0, -1.0 / c]])
        self.maps = {}
        self.current = load
        self.cap_volts = plant.vout

    def advance(self, ticks, drive):
        if ticks not in self.maps:
            both = held_input_integral(self.a, self.b, ticks / CLOCK_HZ)
            phi = linalg.expm(self.a * ticks / CLOCK_HZ)
            self.maps[ticks] = (phi.ravel().tolist(), both.ravel().tolist())
        phi, gam = self.maps[ticks]
        i, v = self.current, self.cap_volts
        self.current = phi[0] * i + phi[1] * v + gam[0] * drive + gam[1] * self.load
        self.cap_volts = phi[2] * i + phi[3] * v + gam[2] * drive + gam[3] * self.load

    def vout(self):
        return self.cap_volts + self.plant.esr * (self.current - self.load)


def phase_edges(plant, phase, start, on_ticks):
    """Switch-node levels of one cycle as seen by the stage, body diode in the dead times."""
    if on_ticks <= DEAD_TICKS:
        return []
    fall = start + on_ticks + 1
    return [(start + 1, phase, -DIODE_V), (start + 1 + DEAD_TICKS, phase, plant.vin),
            (fall, phase, -DIODE_V), (fall + DEAD_TICKS, phase, 0.0)]


def carrier_ticks(plant):
    return int(round(CLOCK_HZ / plant.fsw))


def nominal_duty(plant, load):
    period = carrier_ticks(plant)
    drop = DCR_OHM * load / plant.phases + 2 * DEAD_TICKS / period * DIODE_V
    return (plant.vout + drop) / plant.vin + DEAD_TICKS / period


def stage_ripple(plant, load):
    """Output ripple p-p of the stage with a fixed on-time, in periodic steady state."""
    period = carrier_ticks(plant)
    on_ticks = int(round(nominal_duty(plant, load) * period))
    offsets = [p * period // plant.phases for p in range(plant.phases)]
    edges = []
    for p, offset in enumerate(offsets):
        edges += phase_edges(plant, p, offset - period, on_ticks)
        edges += phase_edges(plant, p, offset, on_ticks)
    edges.sort()

    def one_period(current, cap_volts):
        stage = Stage(plant, load)
        stage.current, stage.cap_volts = current, cap_volts
        levels = [0.0] * plant.phases
        for when, p, level in edges:
            if when <= 0:
                levels[p] = level
        t, volts = 0, [stage.vout()]
        for when, p, level in edges + [(period, 0, None)]:
            if when <= 0 or when > period:
                continue
            if when > t:
                stage.advance(when - t, sum(levels))
                t = when
                volts.append(stage.vout())
            if level is not None:
                levels[p] = level
        return np.array([stage.current, stage.cap_volts]), np.ptp(volts)

    # the period map is affine, so three runs give its fixed point
    offset_vec, _ = one_period(0.0, 0.0)
    columns = [one_period(1.0, 0.0)[0] - offset_vec, one_period(0.0, 1.0)[0] - offset_vec]
    fixed = np.linalg.solve(np.eye(2) - np.column_stack(columns), offset_vec)
    return one_period(*fixed)[1]


def simulate_switching(plant, b, a, load, seed, noise_lsb=NOISE_LSB, settle=SIM_SETTLE):
    """
    Closed loop with the switched stage, the sampler, the integer compensator
    and the latching modulator with its dither. A soft start from zero is
    followed by the load step and the settling time. Returns the output
    extremes and mean and the duty p-p over the window after that.
    """
    rng = random.Random(seed)
    period = carrier_ticks(plant)
    rate = 1 << plant.rate_log2
    target_code = int(round(plant.vout / VOLT_PER_LSB))
    slew = min(SOFT_START_SHARE * RATED_PHASE_AMPS * plant.phases / plant.cap, SOFT_START_MAX)
    ramp_strobes = int(plant.vout / slew * CLOCK_HZ / STROBE_CLOCKS)
    stage = Stage(plant, 0.0)
    stage.current = 0.0
    stage.cap_volts = 0.0
    u_hist = [0] * 3
    e_hist = [0] * 4
    duty_max = 0x8000 << 6
    duty = 0
    updates = []  # (clock when the modulator sees it, duty)
    next_start = [p * period // plant.phases for p in range(plant.phases)]
    dither = [0] * plant.phases
    levels = [0.0] * plant.phases
    edges = []
    first = ramp_strobes + int(settle * CLOCK_HZ / STROBE_CLOCKS)
    strobes = first + int(SIM_WINDOW * CLOCK_HZ / STROBE_CLOCKS)
    code_sum, code_count = 0, 0
    vmin, vmax, vsum = math.inf, -math.inf, 0.0
    duties = []

    for strobe in range(strobes):
        begin = strobe * STROBE_CLOCKS
        end = begin + STROBE_CLOCKS
        measuring = strobe >= first
        if strobe == ramp_strobes:
            stage.load = load
        vref_code = min(target_code, int(slew * end / CLOCK_HZ / VOLT_PER_LSB))

        # carrier starts latch the newest duty
        for p in range(plant.phases):
            while next_start[p] < end:
                start = next_start[p]
                while updates and updates[0][0] <= start:
                    duty = updates.pop(0)[1]
                fine = duty * period >> 12
                total = dither[p] + (fine & 15)
                dither[p] = total & 15
                for edge in phase_edges(plant, p, start, (fine >> 4) + (total >> 4)):
                    heapq.heappush(edges, edge)
                next_start[p] = start + period

        # stage between edges
        t = begin
        while t < end:
            when = min(edges[0][0], end) if edges else end
            if when > t:
                stage.advance(when - t, sum(levels))
                t = when
                if measuring:
                    volts = stage.vout()
                    vmin, vmax = min(vmin, volts), max(vmax, volts)
            while edges and edges[0][0] == t and t < end:
                _, p, level = heapq.heappop(edges)
                levels[p] = level

        # sampler and compensator
        volts = stage.vout()
        if measuring:
            vsum += volts
        code = int(round(volts / VOLT_PER_LSB + noise_lsb * rng.gauss(0.0, 1.0)))
        code_sum += min(max(code, 0), 4095)
        code_count += 1
        if code_count < rate:
            continue
        e_hist = [vref_code - (code_sum >> plant.rate_log2)] + e_hist[:3]
        code_sum, code_count = 0, 0
        acc = sum(bi * ei for bi, ei in zip(b, e_hist)) << COEF_FRAC
        acc -= sum(ai * ui for ai, ui in zip(a, u_hist))
        u = min(max(acc >> COEF_FRAC, 0), duty_max)
        u_hist = [u] + u_hist[:2]
        updates.append((end + LATENCY_CLOCKS, u >> 6))
        if measuring:
            duties.append((u >> 6) / 65536.0)

    return dict(vmin=vmin, vmax=vmax, vmean=vsum / (strobes - first), duty_pp=float(np.ptp(duties)))


def switching_check(plant, b, a, test_limits=False):
    """
    Steady state at 40% load: duty spread from the ripple, added ripple and error
    with noise. With test_limits, the longer settling time and the limits of the
    closed-loop tests apply instead.
    """
    load = LOAD_SHARE * RATED_PHASE_AMPS * plant.phases
    settle = TEST_SETTLE if test_limits else SIM_SETTLE
    own = stage_ripple(plant, load)
    clean = simulate_switching(plant, b, a, load, SIM_SEEDS[0], noise_lsb=0.0, settle=settle)
    ripple, error = 0.0, 0.0
    for seed in SIM_SEEDS:
        run = simulate_switching(plant, b, a, load, seed, settle=settle)
        ripple = max(ripple, run["vmax"] - run["vmin"])
        error = max(error, abs(run["vmean"] - plant.vout))
    if test_limits:
        ok = ripple <= TEST_RIPPLE_MAX * plant.vout and error <= TEST_ERROR_MAX
    else:
        ok = clean["duty_pp"] <= DUTY_SPREAD_MAX and \
            ripple - own <= ADDED_RIPPLE_MAX * plant.vout and error <= ERROR_MAX
    return dict(ok=ok, duty_pp=clean["duty_pp"], ripple=ripple, stage_ripple=own, error=error,
                test_limits=test_limits)


# DESIGN

def integrator_units(bz, az):
    """Exact sum of the b registers, the integrator gain."""
    return float(np.sum(bz) / az[0]) * VOLT_PER_LSB * (1 << HIST_FRAC)


def boxcar(plant, freq):
    """Gain of the R-sample average at freq."""
    rate = 1 << plant.rate_log2
    taps = np.exp(-1j * 2 * math.pi * freq * STROBE_CLOCKS / CLOCK_HZ * np.arange(rate))
    return abs(taps.mean())


def ripple_duty(plant, bz, az):
    """Duty p-p that the fundamental of the output ripple leaves at the compensator output."""
    freq = plant.phases * plant.fsw
    w = 2 * math.pi * freq
    drive = 2 * plant.vin / (plant.phases * math.pi) * \
        abs(math.sin(plant.phases * math.pi * plant.vout / plant.vin))
    s = 1j * w
    stage = (1 + s * plant.esr * plant.cap) / \
        (1 + s * plant.esr * plant.cap + s * s * plant.l_eff * plant.cap)
    z = np.exp(1j * w * plant.control_period)
    comp = np.polyval(bz[::-1], 1 / z) / np.polyval(az[::-1], 1 / z)
    return 2 * drive * abs(stage) * boxcar(plant, freq) * abs(comp)


def structures(plant, rates):
    """Rate and second pole, in order of preference."""
    for rate_log2 in rates:
        trial = replace(plant, rate_log2=rate_log2)
        nyquist = 0.5 / trial.control_period
        poles = [nyquist]
        if plant.phases * plant.fsw / 2 < nyquist:
            poles.append(plant.phases * plant.fsw / 2)
        for pole in poles:
            yield trial, pole


def candidates(plant, pole_hz, delay_periods, fixed_cross):
    nyquist = 0.5 / plant.control_period
    top = min(plant.fsw / 4, nyquist / 4)
    guesses = [fixed_cross] if fixed_cross else np.geomspace(plant.f_lc * 1.3, top, CROSS_STEPS)
    for zero_ratio, f_cross in itertools.product(ZERO_RATIOS, guesses):
        num, den = type3_analog(plant, zero_ratio, pole_hz)
        bz, az = bilinear_prewarped(num, den, plant.control_period, f_cross)
        gain = 1.0 / abs(loop_response(plant, bz, az, delay_periods, [f_cross])[0])
        try:
            b, a = to_registers(bz * gain, az)
        except ValueError:
            continue
        exact = integrator_units(bz * gain, az)
        qb, qa = from_registers(b, a)
        fc, pm, gm = margins(plant, qb, qa, delay_periods)
        if pm is None:
            continue
        poles = closed_loop_poles(plant, qb, qa, delay_periods)
        radius = float(np.max(np.abs(poles)))
        yield dict(plant=plant, b=b, a=a, f_cross=fc, pm=pm, gm=gm, delay=delay_periods,
                   radius=radius, zero_ratio=zero_ratio, pole=pole_hz,
                   stable=radius < 1.0, integrator=abs(sum(b) - exact) / abs(exact),
                   ripple_duty=ripple_duty(plant, qb, qa))


def design(plant, delay_periods=None, fixed_cross=None, rates=RATES_LOG2, simulate=True):
    """
    Rank the designs that meet the margins, the integrator rounding and the
    ripple estimate by crossover, then take the first one that passes the
    switching check. Without one, the design with the best phase margin is
    returned with good set to False.
    """
    ranked = []
    second = []
    fallback = None
    for order, (trial, pole) in enumerate(structures(plant, rates)):
        delay = loop_delay(trial) if delay_periods is None else delay_periods
        for row in candidates(trial, pole, delay, fixed_cross):
            margins_ok = row["stable"] and row["pm"] >= PM_MIN_DEG and row["gm"] >= GM_MIN_DB
            if margins_ok and (fallback is None or row["pm"] > fallback["pm"]):
                fallback = row
            if margins_ok and row["integrator"] <= INTEGRATOR_TOLERANCE:
                second.append((row["ripple_duty"], -row["pm"], len(second), row))
            if not margins_ok or row["pm"] < PM_TARGET_DEG or \
                    row["integrator"] > INTEGRATOR_TOLERANCE or row["ripple_duty"] > RIPPLE_DUTY_MAX:
                continue
            ranked.append((-row["f_cross"] * CROSS_TIE ** order, len(ranked), row))
    ranked.sort(key=lambda item: item[:2])
    for _, _, row in ranked:
        row["check"] = switching_check(row["plant"], row["b"], row["a"]) if simulate else None
        if not simulate or row["check"]["ok"]:
            row["good"] = True
            return row
    # Second tier: the least duty ripple first, at the margins' minimum
    for rate_log2 in rates if simulate and plant.phases == 1 else ():
        trial = replace(plant, rate_log2=rate_log2)
        delay = loop_delay(trial) if delay_periods is None else delay_periods
        for row in candidates(trial, plant.fsw / TEST_POLE_RATIO, delay, fixed_cross):
            if row["stable"] and row["pm"] >= PM_MIN_DEG and row["gm"] >= GM_MIN_DB and \
                    row["integrator"] <= INTEGRATOR_TOLERANCE:
                second.append((row["ripple_duty"], -row["pm"], len(second), row))
    second.sort(key=lambda item: item[:3])
    for _, _, _, row in second[:TEST_TRIALS] if simulate else []:
        row["check"] = switching_check(row["plant"], row["b"], row["a"], test_limits=True)
        if row["check"]["ok"]:
            row["good"] = True
            return row
    if fallback is not None:
        fallback["good"] = False
        fallback["check"] = switching_check(fallback["plant"], fallback["b"], fallback["a"]) \
            if simulate else None
    return fallback


def hex24(v):
    return f"{v & 0xFFFFFF:06X}"


def describe(row):
    plant = row["plant"]
    names = ["b0", "b1", "b2", "b3", "a1", "a2", "a3"]
    lines = [f"plant: {plant.phases} x {plant.l_nh:g} nH, {plant.c_uf:g} uF, "
             f"{plant.esr_uohm:g} uOhm, {plant.vin:g} V in, {plant.vout:g} V out, "
             f"{plant.fsw / 1e6:g} MHz, R = {1 << plant.rate_log2}",
             f"LC resonance {plant.f_lc / 1e3:.1f} kHz, zeros at {row['zero_ratio']:g} of it, "
             f"ESR zero {plant.f_esr / 1e3:.1f} kHz, second pole {row['pole'] / 1e3:.0f} kHz, "
             f"loop delay {row['delay']:.2f} control periods",
             f"crossover {row['f_cross'] / 1e3:.1f} kHz, phase margin {row['pm']:.1f} deg, "
             f"gain margin {row['gm']:.1f} dB, largest closed-loop pole {row['radius']:.4f}",
             f"integrator rounding {100 * row['integrator']:.1f}%, "
             f"duty ripple estimate {100 * row['ripple_duty']:.2f}% p-p"]
    check = row.get("check")
    if check:
        lines.append(f"switching check at {LOAD_SHARE * RATED_PHASE_AMPS * plant.phases:g} A: "
                     f"duty {100 * check['duty_pp']:.2f}% p-p without noise, "
                     f"ripple {1e3 * check['ripple']:.2f} mV p-p "
                     f"(stage {1e3 * check['stage_ripple']:.2f} mV), "
                     f"error {1e3 * check['error']:.2f} mV, "
                     + ("passed" if check["ok"] else "FAILED")
                     + (" (test limits)" if check["test_limits"] else ""))
    for name, v in zip(names, row["b"] + row["a"]):
        lines.append(f"  {name:3s} {v:9d}  0x{hex24(v)}")
    return "\n".join(lines)


def operating_points():
    for phases, fsw, vin, vout in itertools.product((1, 4, 8), (0.5e6, 1.0e6, 2.0e6), (5.0, 12.0),
                                                    (0.5, 1.0, 1.5)):
        yield Plant(phases=phases, fsw=fsw, vin=vin, vout=vout)


def acceptable(row):
    return row is not None and row["good"] and row["stable"] and row["pm"] >= PM_MIN_DEG


def write_table(path):
    lines = ["# Generated by dv/scripts/comp_design.py, do not edit.",
             "# Coefficients are 24-bit register values in hex, in the order b0 b1 b2 b3 a1 a2 a3.",
             "# phases fsw_khz vin_mv vout_mv rate_log2 b0 b1 b2 b3 a1 a2 a3 fc_khz pm_deg gm_db"]

    def row_text(row):
        plant = row["plant"]
        coefs = " ".join(hex24(v) for v in row["b"] + row["a"])
        return (f"{plant.phases} {plant.fsw / 1e3:.0f} {plant.vin * 1e3:.0f} "
                f"{plant.vout * 1e3:.0f} {plant.rate_log2} {coefs} {row['f_cross'] / 1e3:.1f} "
                f"{row['pm']:.1f} {row['gm']:.1f}")

    failures = []
    default = design(Plant(rate_log2=RESET_RATE_LOG2), rates=(RESET_RATE_LOG2,))
    if not acceptable(default):
        failures.append(Plant())
    lines.append("# default bank")
    lines.append(row_text(default))
    lines.append("# operating points")
    test_rows = []
    for plant in operating_points():
        row = design(plant)
        if not acceptable(row):
            failures.append(plant)
        elif row["check"]["test_limits"]:
            test_rows.append(row_text(row))
        else:
            lines.append(row_text(row))
    if test_rows:
        lines.append("# operating points that meet only the limits of the closed-loop tests")
        lines += test_rows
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
    parser.add_argument("--rate-log2", type=int, default=None,
                        help="control rate divider, R = 2^N (default: searched over 2 to 4)")
    parser.add_argument("--delay", type=float, default=None,
                        help="loop delay in control periods (default: pipeline, average "
                             "and modulator)")
    parser.add_argument("--cross", type=float, default=None, help="force a crossover in Hz")
    parser.add_argument("--table", type=Path, default=None,
                        help="also write the default bank and the operating-point table here")
    args = parser.parse_args()

    rates = RATES_LOG2 if args.rate_log2 is None else (args.rate_log2,)
    plant = Plant(l_nh=args.l_nh, phases=args.phases, c_uf=args.c_uf, esr_uohm=args.esr_uohm,
                  vin=args.vin, vout=args.vout, fsw=args.fsw, rate_log2=rates[0])
    row = design(plant, args.delay, args.cross, rates)
    if row is None:
        print("no design found", file=sys.stderr)
        return 1
    print(describe(row))

    plant = row["plant"]
    volts = simulate_load_step(plant, row["b"], row["a"], row["delay"], 50.0,
                               int(round(plant.vout / VOLT_PER_LSB)))
    tail = volts[-100:]
    print(f"50 A load step: lowest {volts.min() * 1e3:.1f} mV, "
          f"final {tail.mean() * 1e3:.2f} mV (ripple {np.ptp(tail) * 1e3:.2f} mV)")

    ok = acceptable(row) and abs(tail.mean() - plant.vout) < 2 * VOLT_PER_LSB
    if args.table:
        failures = write_table(args.table)
        for bad in failures:
            print(f"no design passes the checks at {bad}", file=sys.stderr)
        ok = ok and not failures
    print("loop check " + ("passed" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
