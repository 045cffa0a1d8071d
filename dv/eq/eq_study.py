#!/usr/bin/env python3
"""Double-precision study of the per-channel equalizer in a simplified receiver."""

import argparse
import json
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import eq_taps  # noqa: E402

SAMPLE_NS = 48.0
EPOCH = 250
SYNC = 64
MF_DELAY = eq_taps.MF_CENTER
AMPLITUDE_SHIFT = 6
POWER_LENGTH = 256.0


def gain_word(word):
    return 4096.0 * (word & 0x7FF) * 2.0 ** (word >> 11) / 2.0 / 2.0 ** 40


def loop_gains(symbol_rate):
    step = 1 if symbol_rate < 2.0e6 else 0 if symbol_rate < 4.0e6 else -1
    return gain_word(0x6C71 + step * 0x0800), gain_word(0x27AC + step * 0x0800)


class Config:
    def __init__(self, **fields):
        self.symbol_rate = 2.5e6
        self.roll_off = 0.25
        self.esn0_db = 20.0
        self.echo = 0.0
        self.delay = 0.0
        self.echo_phase = 0.0
        self.level = 1.0
        self.symbols = 20000
        self.mode = "off"
        self.look_ahead = 3
        self.lookback = eq_taps.LOOKBACK
        self.first_tap = eq_taps.FIRST_TAP
        self.taps = eq_taps.TAPS
        self.step = 10
        self.amplitude_shift = AMPLITUDE_SHIFT
        self.amplitude = "mean"
        self.whiten_floor = 0.0
        self.timing_step = 10
        self.normalize = False
        self.constants = "receiver"
        self.adapt_from = 0
        self.seed = 1
        self.trace_every = 0
        self.loop = True
        self.factory = None
        self.__dict__.update(fields)


def received(cfg, rng, symbols):
    sps = eq_taps.BIN_RATE / cfg.symbol_rate
    count = int(len(symbols) * sps)
    offset = rng.uniform(0.0, 1.0)
    u = (np.arange(count) - offset) / sps
    base = np.floor(u).astype(int)
    padded = np.concatenate([np.zeros(20), symbols, np.zeros(40)])
    signal = np.zeros(count, dtype=complex)
    paths = [(1.0, 0.0)]
    if cfg.echo != 0.0:
        paths.append((cfg.echo * np.exp(1j * cfg.echo_phase), cfg.delay))
    for weight, delay in paths:
        shift = int(math.floor(delay))
        for j in range(-9, 10):
            n = base - j - shift
            signal += weight * padded[n + 20] * eq_taps.rrc(u - delay - n, cfg.roll_off)
    sigma = math.sqrt(sps / 10.0 ** (cfg.esn0_db / 10.0) / 2.0)
    signal += sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    pulse = eq_taps.Pulse(cfg.symbol_rate, cfg.roll_off)
    filtered = np.convolve(signal, pulse.taps)[:count] * pulse.scale * cfg.level
    return filtered, offset + MF_DELAY, sps


class Canceller:
    """Taps, histories and trackers of one channel's equalizer.

    Mode "plan" is the structure as first specified: error y - A s_k. Mode "full" adds the
    composite reference over m = -lookback .. L at both phases and the timing term.
    """

    def __init__(self, cfg, total_outputs):
        self.cfg = cfg
        L = cfg.look_ahead
        constants = eq_taps.Pulse(cfg.symbol_rate, cfg.roll_off,
                                  "ideal" if cfg.constants == "ideal" else "receiver")
        self.mid_m, self.mid_q = eq_taps.pulse_constants(constants, L)
        self.mid_low = -(L - 1)
        self.back = L - 1 if cfg.mode in ("plan", "spec") else cfg.lookback
        span = np.arange(-self.back, L + 1)
        if cfg.mode in ("plan", "spec"):
            self.ref_on = (span == 0).astype(float)
            if cfg.mode == "spec":
                p1, p2, p3 = constants(np.array([1.0, 2.0, 3.0]))
                for m, value in ((-1, p1), (1, p1), (-2, p2), (2, p2), (3, p3)):
                    self.ref_on[self.back + m] += value
            self.ref_mid = np.zeros(len(span))
            self.ref_mid[self.back + self.mid_m] = self.mid_q
            self.slope_on = np.zeros(len(span))
            self.slope_mid = np.zeros(len(span))
        else:
            table = eq_taps.reference_constants(constants, L, self.back)
            self.ref_on, self.ref_mid = table["on"], table["mid"]
            self.slope_on, self.slope_mid = table["on_slope"], table["mid_slope"]
        self.use_timing = cfg.mode == "full" and cfg.timing_step > 0
        self.whiten = None
        if cfg.whiten_floor > 0.0:
            structure = eq_taps.Structure(constants, L, self.back, first_tap=cfg.first_tap,
                                          taps=cfg.taps)
            rows = [structure.regressors(k) for k in (0, 1)]
            values, vectors = np.linalg.eigh(sum(r @ r.T for r in rows) / 2.0)
            gains = np.maximum(values, cfg.whiten_floor)
            self.whiten = vectors @ np.diag(np.mean(values) / gains) @ vectors.T
        self.c = np.zeros(cfg.taps, dtype=complex)
        self.s = np.zeros(total_outputs + 64)
        self.d = np.zeros(total_outputs // 2 + 64)
        self.amplitude = 0.0
        self.timing = 0.0
        self.mu = 2.0 ** -cfg.step
        self.mu_timing = 2.0 ** -cfg.timing_step if self.use_timing else 0.0
        self.amplitude_step = 2.0 ** -cfg.amplitude_shift
        self.power = 0.0
        self.first = cfg.first_tap
        self.base = 64

    def decide(self, n, x):
        self.d[self.base // 2 + n] = 1.0 if x.real >= 0.0 else -1.0

    def output(self, k, x, adapt):
        """Output k from interpolant x_k, with the decisions up to symbol floor(k/2) + L."""
        n, phase = divmod(k, 2)
        b = self.base
        dn = b // 2 + n
        L = self.cfg.look_ahead
        if phase == 0:
            s = self.d[dn]
        else:
            s = float(self.mid_q @ self.d[dn + self.mid_low:dn + L + 1])
        self.s[b + k] = s
        regs = self.s[b + k - self.first - self.cfg.taps + 1:b + k - self.first + 1][::-1]
        y = x - self.c @ regs
        window = self.d[dn - self.back:dn + L + 1]
        if phase == 0:
            r = float(self.ref_on @ window)
            u = float(self.slope_on @ window)
            self.power += (abs(x) ** 2 - self.power) / 64.0
        else:
            r = float(self.ref_mid @ window)
            u = float(self.slope_mid @ window)
        if adapt:
            e = y - self.amplitude * r - self.timing * u
            mu = self.mu / self.power if self.cfg.normalize else self.mu
            self.c += mu * e * (regs if self.whiten is None else self.whiten @ regs)
            self.timing += self.mu_timing * e.real * u
            if self.cfg.amplitude == "gradient":
                self.amplitude += self.amplitude_step * e.real * r
        if phase == 0 and (self.cfg.amplitude == "mean" or not adapt):
            self.amplitude += (y.real * self.d[dn] - self.amplitude) * self.amplitude_step
        return y


class Draft:
    """Linear canceller on the interpolants, cursor fixed at one, older taps free."""

    def __init__(self, cfg, total_outputs):
        self.cfg = cfg
        self.w = np.zeros(cfg.taps, dtype=complex)
        self.x = np.zeros(total_outputs + 64, dtype=complex)
        self.amplitude = 0.0
        self.mu = 2.0 ** -cfg.step
        self.base = 64
        self.c = self.w

    def output(self, k, x, adapt):
        b = self.base
        self.x[b + k] = x
        regs = self.x[b + k - self.cfg.taps:b + k][::-1]
        y = x + self.w @ regs
        if k % 2 == 0:
            d = 1.0 if y.real >= 0.0 else -1.0
            self.amplitude += (y.real * d - self.amplitude) * 2.0 ** -AMPLITUDE_SHIFT
            if adapt:
                e = y - self.amplitude * d
                self.w -= self.mu * e * np.conj(regs)
        return y


def simulate(cfg):
    """Timing loop on the equalized path; returns per-symbol position errors and traces."""
    rng = np.random.default_rng(cfg.seed)
    symbols = rng.choice([-1.0, 1.0], cfg.symbols + 40)
    z, first, sps = received(cfg, rng, symbols)
    kp, ki = loop_gains(cfg.symbol_rate) if cfg.loop else (0.0, 0.0)
    interval = sps / 2.0
    lag = 0 if cfg.mode == "off" else (0 if cfg.mode == "draft" else 2 * cfg.look_ahead)
    strobes = 2 * cfg.symbols
    if cfg.factory is not None:
        eq = cfg.factory(cfg, strobes)
    elif cfg.mode in ("plan", "spec", "full"):
        eq = Canceller(cfg, strobes)
    elif cfg.mode == "draft":
        eq = Draft(cfg, strobes)
    else:
        eq = None

    position = first
    corr = 0.0
    integ = 0.0
    power = 0.0
    pending = []
    y_hist = [0j, 0j, 0j]
    positions = np.full(cfg.symbols, np.nan)
    traces = []
    limit = len(z) - 4
    for j in range(strobes):
        if position >= limit:
            break
        base = int(position)
        mu = position - base
        w0 = -mu * (mu - 1.0) * (mu - 2.0) / 6.0
        w1 = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0
        w2 = -(mu + 1.0) * mu * (mu - 2.0) / 2.0
        w3 = (mu + 1.0) * mu * (mu - 1.0) / 6.0
        x = w0 * z[base - 1] + w1 * z[base] + w2 * z[base + 1] + w3 * z[base + 2]
        pending.append((x, position))
        if j % 2 == 0 and eq is not None and cfg.mode != "draft":
            eq.decide(j // 2, x)
        position += interval + corr

        k = j - lag
        if k < 0:
            continue
        xk, pk = pending.pop(0)
        adapt = j // 2 >= cfg.adapt_from
        y = eq.output(k, xk, adapt) if eq is not None else xk
        y_hist = [y_hist[1], y_hist[2], y]
        if k % 2:
            continue
        n = k // 2
        positions[n] = pk - (first + n * sps)
        magnitude = abs(y) ** 2
        power = magnitude * POWER_LENGTH if n == 0 else power + magnitude - power / POWER_LENGTH
        if n >= 2:
            prev, mid, cur = y_hist
            error = ((prev.real - cur.real) * mid.real + (prev.imag - cur.imag) * mid.imag)
            error /= power / POWER_LENGTH
            integ += ki * error
            corr = kp * error + integ
        if cfg.trace_every and n % cfg.trace_every == 0 and eq is not None:
            traces.append((n, positions[n], eq.c.copy(), getattr(eq, 'timing', 0.0),
                           eq.amplitude))
    return positions, traces, sps


def epoch_toa(errors, start, epochs):
    """ToA error (ns) per epoch from the model's line fit through the first 64 strobes."""
    k = np.arange(SYNC)
    weights = (254.0 - 6.0 * k) / 4160.0
    result = []
    for e in range(epochs):
        chunk = errors[start + e * EPOCH:start + e * EPOCH + SYNC]
        if len(chunk) < SYNC or np.isnan(chunk).any():
            break
        result.append(float(weights @ chunk) * SAMPLE_NS)
    return np.array(result)


def timing_ns(symbol_rate, symbols):
    return symbols * 1.0e9 / symbol_rate


CHECKS = []


def check(name, passed, detail):
    CHECKS.append((name, bool(passed), detail))


def pulse_section(out):
    print("\ncomposite pulse of the 33-tap matched filter (unit centre)")
    print("rate MBd  roll-off  p(1)     p(2)     p(3)     q0 recv  q0 RC    q1 recv  q1 RC")
    rows = []
    for roll_off in (0.25, 0.35):
        for rate in (1.25e6, 2.5e6, 5.0e6):
            pulse = eq_taps.Pulse(rate, roll_off)
            ideal = eq_taps.Pulse(rate, roll_off, "ideal")
            p = pulse(np.array([1.0, 2.0, 3.0]))
            q = pulse(np.array([0.5, -0.5, -1.5, -2.5]))
            qi = ideal(np.array([0.5, -1.5]))
            print(f"{rate / 1e6:8.2f}  {roll_off:8.2f}  {p[0]:+.4f}  {p[1]:+.4f}  {p[2]:+.4f}  "
                  f"{q[0]:.4f}   {qi[0]:.4f}   {q[2]:+.4f}  {qi[1]:+.4f}")
            rows.append({"rate": rate, "roll_off": roll_off, "isi": p.tolist(),
                         "mid": pulse(0.5 - np.arange(-2, 4)).tolist()})
    print("\nreset values q_m, m = -2 .. 3 (raised cosine), signed 16 bits with 14 fraction bits")
    words = {}
    for roll_off in (0.25, 0.35):
        m, q = eq_taps.pulse_constants(eq_taps.Pulse(2.5e6, roll_off, "ideal"), 3)
        codes = [int(round(v * 16384.0)) & 0xFFFF for v in q]
        words[roll_off] = codes
        print(f"  {roll_off}: " + " ".join(f"{v:+.5f}" for v in q) + "  " +
              " ".join(f"0x{c:04X}" for c in codes))
    out["pulse"] = {"rows": rows, "reset_words": {str(k): v for k, v in words.items()}}


def structure_section(out, quick):
    print("\nno echo, rest point of loop and taps, 2.5 MBd, roll-off 0.25 (analytic)")
    print("reference                      timing term  lookback  Gardner null ns  loop-through")
    rate = 2.5e6
    pulse = eq_taps.Pulse(rate, 0.25)
    ideal = eq_taps.Pulse(rate, 0.25, "ideal")
    cases = [("plan, RC constants", ideal, None, False, 2, False),
             ("plan, composite constants", pulse, None, False, 2, False),
             ("p_1..p_3 on time, taps from 3", pulse, None, False, 3, True),
             ("composite, both phases", pulse, 8, False, 2, False),
             ("composite, both phases", pulse, 2, True, 2, False),
             ("composite, both phases", pulse, 8, True, 2, False),
             ("composite, both phases", pulse, 12, True, 2, False),
             ("composite, both phases", pulse, 16, True, 2, False)]
    rows = []
    for name, constants, lookback, timing, first, interference in cases:
        structure = eq_taps.Structure(constants, 3, lookback, timing, first_tap=first,
                                      interference=interference)
        slope = eq_taps.loop_through(structure, pulse)
        taps = eq_taps.solve(structure, pulse)[0]
        null = eq_taps.gardner_null(structure, pulse, taps) * timing_ns(rate, 1.0)
        back = "-" if lookback is None else str(lookback)
        print(f"{name:30s} {'yes' if timing else 'no':11s}  {back:8s}  {null:+15.3f}  {slope:12.3f}")
        if lookback == 16:
            check("no-echo null of the amended structure within 0.01 ns", abs(null) < 0.01,
                  f"{null:+.4f} ns")
            check("loop-through slope of the amended structure below 0.5", slope < 0.5,
                  f"{slope:+.3f}")
        rows.append({"reference": name, "lookback": lookback, "timing_term": timing,
                     "null_ns": null, "loop_through": slope})
    out["structure"] = rows

    print("\nno echo, lookback 16 with timing term, every rate and roll-off")
    for roll_off in (0.25, 0.35):
        for rate in (1.25e6, 5.0e6):
            pulse = eq_taps.Pulse(rate, roll_off)
            structure = eq_taps.Structure(pulse, 3, 16)
            taps = eq_taps.solve(structure, pulse)[0]
            null = eq_taps.gardner_null(structure, pulse, taps) * timing_ns(rate, 1.0)
            slope = eq_taps.loop_through(structure, pulse)
            print(f"  {rate / 1e6:.2f} MBd {roll_off}: null {null:+.4f} ns, "
                  f"loop-through {slope:+.3f}, largest tap {np.abs(taps).max():.1e}")

    rows = [eq_taps.Structure(eq_taps.Pulse(rate, 0.25), 3, 16).regressors(k) for k in (0, 1)]
    values = np.linalg.eigvalsh(sum(r @ r.T for r in rows) / 2.0)
    print("\nregressor correlation eigenvalues, L = 3, 2.5 MBd: " +
          " ".join(f"{v:.1e}" for v in values[:10]) + " ... " + f"{values[-1]:.2f}")
    out["eigenvalues"] = values.tolist()


ECHO_CASES = [(2.5e6, 1.5), (2.5e6, 2.5), (2.5e6, 4.0), (5.0e6, 5.0)]
PHASES = (0, 90, 180, 270)


def look_ahead_section(out, quick):
    print("\nechoes of 0.1, rest point with fully converged taps (analytic), bias ns and "
          "residual echo dB")
    print("rate  delay phase   off      | L=2                | L=3                | L=4")
    rows = []
    phases = (0,) if quick else (0, 90)
    for rate, delay in ECHO_CASES:
        pulse = eq_taps.Pulse(rate, 0.25)
        for phase in phases:
            channel = dict(echo=0.1, delay=delay, echo_phase=np.radians(phase))
            off = eq_taps.gardner_null(eq_taps.Structure(pulse, 3, None), pulse, None, **channel)
            line = f"{rate / 1e6:4.1f}  {delay:5.1f} {phase:5d}  {off * timing_ns(rate, 1):+8.3f} "
            row = {"rate": rate, "delay": delay, "phase": phase,
                   "off_ns": off * timing_ns(rate, 1)}
            for L in (2, 3, 4):
                structure = eq_taps.Structure(pulse, L, 16)
                timing, taps, _, _ = eq_taps.rest_point(structure, pulse, **channel)
                residual = eq_taps.residual_echo(structure, pulse, taps, timing, **channel)
                line += f"| {timing * timing_ns(rate, 1):+7.3f} {10 * np.log10(residual):6.1f}  "
                row[f"L{L}"] = (timing * timing_ns(rate, 1), 10 * np.log10(residual))
            print(line)
            rows.append(row)
    out["look_ahead"] = rows


def span_section(out, quick):
    print("\ntap span: residual echo (dB) of converged taps against echo delay, 2.5 MBd, phase 0")
    pulse = eq_taps.Pulse(2.5e6, 0.25)
    structure = eq_taps.Structure(pulse, 3, 16)
    delays = (0.5, 1.0, 1.5, 6.25, 12.5, 13.0) if quick else (
        0.5, 0.75, 1.0, 1.25, 1.5, 3.3, 6.25, 9.7, 12.0, 12.5, 12.75, 13.0)
    rows = []
    for delay in delays:
        channel = dict(echo=0.1, delay=delay, echo_phase=0.0)
        taps = eq_taps.solve(structure, pulse, **channel)[0]
        residual = 10 * np.log10(eq_taps.residual_echo(structure, pulse, taps, **channel))
        rows.append((delay, residual))
    print("  " + "  ".join(f"{d:g}: {r:.1f}" for d, r in rows))
    out["span"] = rows


def causal_bias(pulse, channel, depth=24):
    """Rest point of a canceller on past decisions alone, one tap set per phase."""
    reference = eq_taps.Structure(pulse, 3, 16)
    W = eq_taps.WINDOW

    def fit(timing):
        sets = []
        for k in (0, 1):
            rows = np.zeros((depth, 2 * W + 1))
            rows[np.arange(depth), W - 1 - np.arange(depth)] = 1.0
            basis = np.vstack([rows, reference.slope(k)])
            x = eq_taps.received(pulse, k, timing, **channel) - reference.reference(k)
            sets.append((rows, np.linalg.solve(basis @ basis.T, basis @ x)[:depth]))
        return sets

    def null(sets):
        def mean(timing):
            outputs = []
            for k in (0, 1, 2):
                rows, taps = sets[k % 2]
                x = eq_taps.received(pulse, k, timing, **channel)
                outputs.append(x - taps @ np.roll(rows, k // 2, axis=1))
            return np.real(np.sum((outputs[0] - outputs[2]) * np.conj(outputs[1])))
        return eq_taps.bisect(mean, -0.3, 0.3)

    timing = 0.0
    for _ in range(30):
        timing = null(fit(timing))
    return timing


def failing_section(out, quick):
    print("\ncanceller on past decisions alone, echo 0.1 three symbols late, 2.5 MBd (analytic)")
    pulse = eq_taps.Pulse(2.5e6, 0.25)
    rows = []
    for phase in PHASES:
        channel = dict(echo=0.1, delay=3.0, echo_phase=np.radians(phase))
        off = eq_taps.gardner_null(eq_taps.Structure(pulse, 3, None), pulse, None, **channel)
        bias = causal_bias(pulse, channel)
        print(f"  phase {phase:3d}: equalizer off {off * 400:+.3f} ns, past-decision canceller "
              f"{bias * 400:+.3f} ns")
        rows.append((phase, off * 400, bias * 400))
    out["causal"] = rows

    print("\nno echo, time-domain, earlier forms (S = 10), 2.5 MBd unless named")
    print("structure                 Es/N0  symbols  first tap        ToA mean ns (per 10,000)")
    symbols = 12000 if quick else 42000
    rows = []
    for name, fields in (("first draft", dict(mode="draft")),
                         ("plan, RC constants", dict(mode="plan", constants="ideal")),
                         ("plan, composite consts", dict(mode="plan")),
                         ("p_1..p_3, taps from 3", dict(mode="spec", first_tap=3)),
                         ("p_1..p_3, taps from 3, 5MBd", dict(mode="spec", first_tap=3,
                                                             symbol_rate=5.0e6)),
                         ("p_1..p_3, taps from 3, 1.25", dict(mode="spec", first_tap=3,
                                                             symbol_rate=1.25e6))):
        for esn0 in (20.0, 10.0):
            cfg = Config(esn0_db=esn0, symbols=symbols, trace_every=1000, **fields)
            errors, traces, _ = simulate(cfg)
            off_errors = simulate(Config(esn0_db=esn0, symbols=symbols,
                                         symbol_rate=cfg.symbol_rate))[0]
            blocks = []
            for start in range(2000, symbols - 2000, 10000):
                toa = epoch_toa(errors, start, 40) - epoch_toa(off_errors, start, 40)
                blocks.append(toa.mean())
            first = traces[-1][2][0]
            print(f"{name:25s} {esn0:5.0f}  {symbols:7d}  {first.real:+.4f}{first.imag:+.4f}j  " +
                  " ".join(f"{b:+.2f}" for b in blocks))
            rows.append({"structure": name, "esn0": esn0, "first_tap": [first.real, first.imag],
                         "toa_blocks": blocks})
    out["failing"] = rows


def measure(cfg, settle, epochs):
    errors = simulate(cfg)[0]
    toa = epoch_toa(errors, cfg.adapt_from + settle, epochs)
    return toa


def no_harm_section(out, quick, step, settle):
    print("\nno echo, equalizer adapting against off, 2.5 MBd, roll-off 0.25 (time-domain)")
    print("Es/N0  seed  off mean/RMS ns   on mean/RMS ns    RMS ratio  moved ns  3 SE ns")
    epochs = 40 if quick else 200
    rows = []
    for esn0 in (10.0, 20.0):
        for seed in ((1,) if quick else (1, 2, 3, 4)):
            symbols = 1000 + settle + epochs * EPOCH + 200
            common = dict(esn0_db=esn0, symbols=symbols, seed=seed, adapt_from=1000)
            off = measure(Config(mode="off", **common), settle, epochs)
            on = measure(Config(mode="full", step=step, **common), settle, epochs)
            moved = on.mean() - off.mean()
            limit = 3.0 * off.std() / np.sqrt(len(off))
            print(f"{esn0:5.0f}  {seed:4d}  {off.mean():+6.3f}/{off.std():5.3f}     "
                  f"{on.mean():+6.3f}/{on.std():5.3f}     {on.std() / off.std():6.3f}  "
                  f"{moved:+8.3f}  {limit:7.3f}")
            check(f"no harm at {esn0:g} dB, seed {seed}: RMS ratio at most 1.1",
                  on.std() / off.std() <= 1.1, f"{on.std() / off.std():.3f}")
            check(f"no harm at {esn0:g} dB, seed {seed}: mean moved under 3 SE",
                  abs(moved) < limit, f"{moved:+.3f} ns against {limit:.3f} ns")
            rows.append({"esn0": esn0, "seed": seed, "off": [off.mean(), off.std()],
                         "on": [on.mean(), on.std()], "epochs": len(on)})
    out["no_harm"] = rows


def echo_section(out, quick, step, settle):
    print("\nechoes of 0.1, time-domain, after the settle count (S = %d)" % step)
    print("rate  delay phase Es/N0  off mean/RMS ns    on mean/RMS ns    limit ns  RMS ratio")
    epochs = 40 if quick else 200
    cases = [(2.5e6, 1.5), (2.5e6, 2.5)] if quick else ECHO_CASES
    phases = (0,) if quick else PHASES
    rows = []
    seed = 100
    for rate, delay in cases:
        for phase in phases:
            for esn0 in (10.0, 20.0):
                seed += 1
                symbols = 1000 + settle + epochs * EPOCH + 200
                common = dict(symbol_rate=rate, esn0_db=esn0, symbols=symbols, adapt_from=1000,
                              echo=0.1, delay=delay, echo_phase=np.radians(phase), seed=seed)
                off = measure(Config(mode="off", **common), settle, epochs)
                on = measure(Config(mode="full", step=step, **common), settle, epochs)
                limit = max(3.0 * on.std() / np.sqrt(len(on)), 0.05)
                print(f"{rate / 1e6:4.1f}  {delay:5.1f} {phase:5d} {esn0:5.0f}  "
                      f"{off.mean():+7.3f}/{off.std():5.3f}    {on.mean():+7.3f}/{on.std():5.3f}"
                      f"    {limit:6.3f}  {on.std() / off.std():6.3f}"
                      f"{'' if abs(on.mean()) <= limit else '  missed'}")
                check(f"echo {delay:g} symbols at {rate / 1e6:g} MBd, {phase} deg, {esn0:g} dB: "
                      "mean within the limit", abs(on.mean()) <= limit,
                      f"{on.mean():+.3f} ns against {limit:.3f} ns")
                check(f"echo {delay:g} symbols at {rate / 1e6:g} MBd, {phase} deg, {esn0:g} dB: "
                      "RMS within 1.25 of off", on.std() / off.std() <= 1.25,
                      f"{on.std() / off.std():.3f}")
                rows.append({"rate": rate, "delay": delay, "phase": phase, "esn0": esn0,
                             "off": [off.mean(), off.std()], "on": [on.mean(), on.std()],
                             "limit": limit})
    out["echo"] = rows


def convergence_section(out, quick, step):
    print("\nconvergence from zero taps, echo 0.1 at 2.5 symbols phase 0, 2.5 MBd (S = %d)" % step)
    print("Es/N0 level  norm  residual dB of epoch-averaged taps at 1k 2k 3k 5k symbols"
          "   instant 5k  distance 5k  weighted")
    rate, delay = 2.5e6, 2.5
    pulse = eq_taps.Pulse(rate, 0.25)
    structure = eq_taps.Structure(pulse, 3, 16)
    channel = dict(echo=0.1, delay=delay, echo_phase=0.0)
    best = eq_taps.minimum_error_taps(rate, 0.25, 0.1, delay, 0.0)
    correlation = sum(r @ r.T for r in (structure.regressors(k) for k in (0, 1))) / 2.0
    runs = [(20.0, 1.0, False), (10.0, 1.0, False), (6.0, 1.0, False), (20.0, 0.1, False),
            (10.0, 0.1, False), (6.0, 0.1, False), (20.0, 1.0, True), (20.0, 0.3, True),
            (20.0, 0.1, True)]
    if quick:
        runs = runs[:2]
    rows = []
    for esn0, level, normalize in runs:
        cfg = Config(mode="full", esn0_db=esn0, level=level, symbols=6300, adapt_from=1000,
                     step=step, normalize=normalize, trace_every=10, **channel)
        try:
            with np.errstate(all="ignore"):
                _, traces, _ = simulate(cfg)
        except ValueError:
            print(f"{esn0:5.0f} {level:5.2f}  {'yes' if normalize else 'no ':4s}  diverged")
            rows.append({"esn0": esn0, "level": level, "normalize": normalize,
                         "diverged": True})
            continue
        counts = np.array([t[0] for t in traces]) - 1000
        taps = np.array([t[2] for t in traces]) / level
        marks = []
        for end in (1000, 2000, 3000, 5000):
            chosen = (counts > end - EPOCH) & (counts <= end)
            average = taps[chosen].mean(axis=0)
            marks.append(10 * np.log10(eq_taps.residual_echo(structure, pulse, average,
                                                             **channel)))
        last = taps[np.argmin(np.abs(counts - 5000))]
        instant = 10 * np.log10(eq_taps.residual_echo(structure, pulse, last, **channel))
        distance = np.linalg.norm(average - best) / 0.1
        gap = average - best
        weighted = np.sqrt(np.real(np.conj(gap) @ correlation @ gap)) / 0.1
        print(f"{esn0:5.0f} {level:5.2f}  {'yes' if normalize else 'no ':4s}  " +
              " ".join(f"{m:6.1f}" for m in marks) +
              f"   {instant:9.1f}  {distance:9.3f}  {weighted:8.3f}")
        if not normalize:
            check(f"convergence at {esn0:g} dB, level {level:g}: residual 20 dB down by "
                  "5,000 symbols", marks[-1] <= -20.0, f"{marks[-1]:.1f} dB")
        rows.append({"esn0": esn0, "level": level, "normalize": normalize, "residual": marks,
                     "instant": instant, "distance": distance, "weighted": weighted})
    power = sum(structure.regressor(k) @ structure.regressor(k) for k in (0, 1)) / 2.0
    outputs = 2 * 5000
    print("floor of an ideal batch estimate of 24 complex taps from 5,000 symbols "
          f"(regressor power {power:.2f}): " + ", ".join(
              f"{10 * np.log10(24 / 10 ** (e / 10) / (outputs * 0.01 * power)):.1f} dB at {e:g} dB"
              for e in (6.0, 10.0, 20.0)))
    out["convergence"] = rows


def variants_section(out, quick):
    print("\necho 0.1 at 1.5 symbols, phase 0, 20 dB: variants of step and update")
    epochs = 40 if quick else 200
    settle = 5000
    common = dict(esn0_db=20.0, echo=0.1, delay=1.5, echo_phase=0.0, adapt_from=1000, seed=5,
                  symbols=1000 + settle + epochs * EPOCH + 200)
    off = measure(Config(mode="off", **common), settle, epochs)
    print(f"  off: {off.mean():+.3f}/{off.std():.3f} ns")
    rows = []
    for name, fields in (("S = 8", dict(step=8)), ("S = 10", dict(step=10)),
                         ("S = 12", dict(step=12)),
                         ("S = 10, update whitened", dict(step=10, whiten_floor=0.1)),
                         ("S = 10, A by gradient", dict(step=10, amplitude="gradient"))):
        on = measure(Config(mode="full", **fields, **common), settle, epochs)
        print(f"  {name:26s} {on.mean():+.3f}/{on.std():.3f} ns, RMS ratio "
              f"{on.std() / off.std():.3f}")
        rows.append({"variant": name, "on": [on.mean(), on.std()]})
    out["variants"] = rows


def settle_section(out, quick, step):
    print("\nGardner null (ns) of epoch-averaged taps against adapted symbols, 20 dB, no loop")
    print("delay  " + " ".join(f"{n:>7d}" for n in (1000, 2000, 5000, 10000, 20000, 40000)) +
          "   converged")
    rows = []
    for delay in ((2.5,) if quick else (1.5, 2.5, 4.0)):
        rate = 2.5e6
        pulse = eq_taps.Pulse(rate, 0.25)
        structure = eq_taps.Structure(pulse, 3, 16)
        channel = dict(echo=0.1, delay=delay, echo_phase=0.0)
        final = eq_taps.gardner_null(structure, pulse, eq_taps.solve(structure, pulse,
                                                                     **channel)[0], **channel)
        cfg = Config(mode="full", esn0_db=20.0, symbols=(12000 if quick else 42000),
                     adapt_from=1000, step=step, trace_every=10, loop=False, **channel)
        _, traces, _ = simulate(cfg)
        counts = np.array([t[0] for t in traces]) - 1000
        taps = np.array([t[2] for t in traces])
        nulls = []
        for end in (1000, 2000, 5000, 10000, 20000, 40000):
            chosen = (counts > end - EPOCH) & (counts <= end)
            if not chosen.any():
                continue
            nulls.append(eq_taps.gardner_null(structure, pulse, taps[chosen].mean(axis=0),
                                              **channel) * timing_ns(rate, 1))
        print(f"{delay:5.1f}  " + " ".join(f"{v:+7.3f}" for v in nulls) +
              f"   {final * timing_ns(rate, 1):+7.3f}")
        rows.append({"delay": delay, "nulls": nulls, "converged": final * timing_ns(rate, 1)})
    out["settle"] = rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true", help="short form for CI")
    parser.add_argument("--step", type=int, default=10)
    parser.add_argument("--settle", type=int, default=5000)
    parser.add_argument("--sections", default=None)
    parser.add_argument("--out", type=Path, default=Path("build/eq/eq_study.json"))
    args = parser.parse_args()
    began = time.time()
    out = {"step": args.step, "settle": args.settle, "quick": args.quick}
    if args.sections is None:
        args.sections = ("pulse,structure,noharm" if args.quick else
                         "pulse,structure,lookahead,span,failing,noharm,echo,convergence,"
                         "variants,settle")
    sections = args.sections.split(",")
    actions = {"pulse": lambda: pulse_section(out),
               "structure": lambda: structure_section(out, args.quick),
               "lookahead": lambda: look_ahead_section(out, args.quick),
               "span": lambda: span_section(out, args.quick),
               "failing": lambda: failing_section(out, args.quick),
               "noharm": lambda: no_harm_section(out, args.quick, args.step, args.settle),
               "echo": lambda: echo_section(out, args.quick, args.step, args.settle),
               "convergence": lambda: convergence_section(out, args.quick, args.step),
               "variants": lambda: variants_section(out, args.quick),
               "settle": lambda: settle_section(out, args.quick, args.step)}
    for name in sections:
        if name not in actions:
            sys.exit(f"unknown section {name}")
        actions[name]()
        sys.stdout.flush()
    print("\nchecks")
    for name, passed, detail in CHECKS:
        print(f"  {'met   ' if passed else 'MISSED'} {name} ({detail})")
    out["checks"] = [{"check": n, "met": p, "detail": d} for n, p, d in CHECKS]
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(json.dumps(out, indent=1, default=float))
    print(f"\n{time.time() - began:.0f} s")
    missed = sum(not passed for _, passed, _ in CHECKS)
    if missed:
        print(f"{missed} of {len(CHECKS)} checks missed")
        sys.exit(1)


if __name__ == "__main__":
    main()
