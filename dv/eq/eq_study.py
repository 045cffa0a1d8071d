#!/usr/bin/env python3
"""Double-precision study of the one-echo equalizer in a simplified receiver."""

import argparse
import copy
import json
import math
import sys
import time
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import eq_taps  # noqa: E402

SAMPLE_NS = 1.0e9 / eq_taps.BIN_RATE
EPOCH = 250
SYNC = 64
UNIT = 16384.0
POWER_LENGTH = 256.0
SETTLE = 12000
SEARCHING, NO_ECHO, TRACKING, LIMIT = 0, 1, 2, 3
STATE_NAMES = {SEARCHING: "searching", NO_ECHO: "no echo", TRACKING: "tracking",
               LIMIT: "at a limit"}


def gain_word(word):
    return 4096.0 * (word & 0x7FF) * 2.0 ** (word >> 11) / 2.0 / 2.0 ** 40


def loop_gains(symbol_rate):
    step = 1 if symbol_rate < 2.0e6 else 0 if symbol_rate < 4.0e6 else -1
    return gain_word(0x6C71 + step * 0x0800), gain_word(0x27AC + step * 0x0800)


class Params:
    """The equalizer's constants and control fields, as the specification sets them."""

    def __init__(self, **fields):
        self.lag_min = -3
        self.lag_max = 15
        self.window = 3.0
        self.block = 32
        self.search_blocks = 32
        self.search_first = 2
        self.search_last = 25
        self.warm_blocks = 4
        self.step_gain = 12
        self.step_delay = 13
        self.step_ref = 7
        self.step_timing = -1
        self.fast_blocks = 0
        self.fast_shift = 2
        self.threshold = 3120
        self.threshold_fraction = 12
        self.floor = 10
        self.lost = 16
        self.start_shift = 10
        self.start_offset = 0.125
        self.two_windows = True
        self.start_floor = True
        self.gain_limit = 2.0 ** 17
        self.delay_min = 1.0
        self.delay_max = 12.5
        self.table_steps = eq_taps.TABLE_STEPS
        self.table_points = eq_taps.TABLE_POINTS
        self.__dict__.update(fields)

    @property
    def look_ahead(self):
        return -self.lag_min


class Estimate:
    def __init__(self, search_lags, warm=0):
        self.warm = warm
        self.a = 0j
        self.tau = 0.0
        self.amp = 0.0
        self.timing = 0.0
        self.state = SEARCHING
        self.window = 0
        self.memory = None
        self.fast = 0
        self.low = 0
        self.sums = np.zeros(search_lags, dtype=complex)
        self.started = False
        self.ended = False
        self.saturated = False
        self.limited = False
        self.window_peak = None


class Engine:
    """Block update, search and tap formation of one channel in double precision."""

    def __init__(self, params, table):
        self.p = params
        self.values, self.slopes = table
        phase, lag, where = eq_taps.lag_grid(params.lag_min, params.lag_max)
        self.lags = len(lag) // 2
        self.where = where
        self.ref_value, self.ref_slope = self.read(where)
        lags = np.arange(params.search_first, params.search_last + 1)
        self.search_lags = lags
        self.search_index = (lags % 2) * self.lags + (lags // 2 - params.lag_min)

    def read(self, t):
        return eq_taps.table_read(self.values, self.slopes, t, self.p.table_steps)

    def taps(self, est):
        """Echo taps h(p, j) and reference rows f(p, j), phase-major over the lags."""
        if est.state in (TRACKING, LIMIT):
            tau = min(max(est.tau, self.p.delay_min), self.p.delay_max)
            t = self.where - tau
            value, _ = self.read(t)
            h = np.where(t <= self.p.window, est.a * value, 0.0)
        else:
            h = np.zeros(len(self.where), dtype=complex)
        f = est.amp * self.ref_value + est.timing * self.ref_slope
        return h, f

    def gradients(self, est, sums):
        t = self.where - est.tau
        value, slope = self.read(t)
        used = t <= self.p.window
        return np.sum(value[used] * sums[used]), np.sum(slope[used] * sums[used])

    def detect(self, q):
        peak = int(np.argmax(q))
        noise = q.sum() - q[peak]
        if peak > 0:
            noise -= q[peak - 1]
        if peak < len(q) - 1:
            noise -= q[peak + 1]
        hit = q[peak] * 2.0 ** self.p.threshold_fraction >= self.p.threshold * noise
        return peak, hit

    def update(self, est, sums):
        """The next estimate from a block's sums G (phase-major) and the estimate then."""
        p = self.p
        new = copy.copy(est)
        new.started = new.ended = new.saturated = new.limited = False
        new.window_peak = None
        real = sums.real
        new.amp = est.amp + np.sum(self.ref_value * real) * 2.0 ** -p.step_ref
        if p.step_timing is None:
            new.timing = est.timing + np.sum(self.ref_slope * real) * 2.0 ** -p.step_ref
        elif p.step_timing >= 0:
            new.timing = est.timing + np.sum(self.ref_slope * real) * 2.0 ** -p.step_timing
        else:
            new.timing = 0.0
        if est.state == SEARCHING and est.warm > 0:
            new.warm = est.warm - 1
            return new
        if est.state in (SEARCHING, NO_ECHO):
            new.sums = est.sums + sums[self.search_index]
            new.window = est.window + 1
            if new.window >= p.search_blocks:
                q = np.abs(new.sums) ** 2
                peak, hit = self.detect(q)
                lag = int(self.search_lags[peak])
                new.window_peak = (lag, bool(hit), float(q[peak]))
                paired = (est.memory is not None and abs(lag - est.memory) <= 1) or \
                    not p.two_windows
                start = new.sums[peak] * 2.0 ** -p.start_shift
                strong = abs(start) ** 2 * 2.0 ** p.floor >= new.amp ** 2 or not p.start_floor
                if hit and paired and strong:
                    above = q[peak + 1] if peak + 1 < len(q) else 0.0
                    below = q[peak - 1] if peak > 0 else 0.0
                    tau = lag / 2.0 + (p.start_offset if above > below else -p.start_offset)
                    new.tau = min(max(tau, p.delay_min), p.delay_max)
                    new.a = start
                    new.state = LIMIT if new.tau in (p.delay_min, p.delay_max) else TRACKING
                    new.fast = p.fast_blocks
                    new.low = 0
                    new.memory = None
                    new.started = True
                else:
                    new.memory = lag if hit else None
                    new.state = NO_ECHO
                new.sums = np.zeros_like(est.sums)
                new.window = 0
            return new
        gain, delay = self.gradients(est, sums)
        shift = p.fast_shift if est.fast > 0 else 0
        a = est.a + gain * 2.0 ** -(p.step_gain - shift)
        re = min(max(a.real, -p.gain_limit), p.gain_limit)
        im = min(max(a.imag, -p.gain_limit), p.gain_limit)
        new.saturated = (re, im) != (a.real, a.imag)
        new.a = complex(re, im)
        power = abs(est.a) ** 2
        if power * 2.0 ** p.floor >= est.amp ** 2:
            exponent = max(0, math.floor(math.log2(power))) if power >= 1.0 else 0
            tau = est.tau - 2.0 ** -(p.step_delay - shift) * 2.0 ** -exponent * (
                np.conj(est.a) * delay).real
            new.tau = min(max(tau, p.delay_min), p.delay_max)
            new.limited = new.tau != tau
        new.state = LIMIT if new.tau in (p.delay_min, p.delay_max) else TRACKING
        new.fast = max(0, est.fast - 1)
        if abs(new.a) ** 2 * 2.0 ** p.floor < new.amp ** 2:
            new.low = est.low + 1
        else:
            new.low = 0
        if new.low >= max(p.lost, 1):
            new.a = 0j
            new.state = NO_ECHO
            new.sums = np.zeros_like(est.sums)
            new.window = 0
            new.memory = None
            new.low = 0
            new.fast = 0
            new.ended = True
        return new


class Equalizer:
    """One channel's equalizer: look-ahead, taps, accumulators and block schedule."""

    def __init__(self, params, table, engine=None):
        self.p = params
        self.engine = engine or Engine(params, table)
        self.est = Estimate(len(self.engine.search_lags), params.warm_blocks)
        self.pending = None
        self.set_taps()
        self.errors = ([], [])
        self.indices = ([], [])
        self.on_count = 0
        self.blocks = []
        self.starts = []
        self.ends = []
        self.windows = []

    fixed = None

    def set_taps(self):
        h, f = self.engine.taps(self.est)
        n = self.engine.lags
        self.matrix = []
        for phase in (0, 1):
            hp = h[phase * n:(phase + 1) * n][::-1]
            fp = f[phase * n:(phase + 1) * n][::-1]
            self.matrix.append(np.vstack([hp, hp + fp]))

    def write(self, **fields):
        for name, value in fields.items():
            setattr(self.est, name, value)
        self.pending = None
        self.set_taps()

    def block_end(self, decisions, n):
        lags = self.engine.lags
        sums = np.zeros(2 * lags, dtype=complex)
        for phase in (0, 1):
            if self.errors[phase]:
                rows = np.asarray(self.indices[phase])[:, None] + np.arange(lags)[None, :]
                sums[phase * lags:(phase + 1) * lags] = (
                    np.asarray(self.errors[phase]) @ decisions[rows])[::-1]
        self.errors = ([], [])
        self.indices = ([], [])
        if self.pending is not None:
            self.est = self.pending
            if self.est.started:
                self.starts.append(n)
            if self.est.ended:
                self.ends.append(n)
            if self.est.window_peak is not None:
                self.windows.append((n,) + self.est.window_peak)
            self.set_taps()
        self.blocks.append((n, self.est.a, self.est.tau, self.est.amp, self.est.timing,
                            self.est.state))
        self.pending = self.engine.update(self.est, sums)


class Config:
    def __init__(self, **fields):
        self.symbol_rate = 2.5e6
        self.roll_off = 0.25
        self.esn0_db = 20.0
        self.echoes = ()
        self.level = 1.0
        self.symbols = 20000
        self.equalizer = True
        self.adapt_from = 1000
        self.seed = 1
        self.loop = True
        self.params = None
        self.table = None
        self.factory = None
        self.bin_response = True
        self.integer_input = False
        self.__dict__.update(fields)


def echo(gain, delay, phase_deg=0.0):
    return (gain * np.exp(1j * np.radians(phase_deg)), delay)


def received(cfg, rng, symbols):
    """Matched-filter output at the bin rate in interpolant LSBs, and symbol 0's position."""
    sps = eq_taps.BIN_RATE / cfg.symbol_rate
    count = int(len(symbols) * sps)
    offset = rng.uniform(0.0, 1.0)
    u = (np.arange(count) - offset) / sps
    base = np.floor(u).astype(np.int64)
    frac = u - base
    pad = 40
    padded = np.concatenate([np.zeros(pad), symbols, np.zeros(pad)])
    pulse = eq_taps.bin_pulse(cfg.symbol_rate, cfg.roll_off, cfg.bin_response)
    reach = int(pulse.span) - 1
    signal = np.zeros(count, dtype=complex)
    for gain, delay in ((1.0, 0.0),) + tuple(cfg.echoes):
        shift = int(math.floor(delay))
        rest = delay - shift
        for j in range(-reach, reach + 1):
            n = base - j - shift
            weight = pulse(frac - rest + j)
            signal += gain * padded[np.clip(n + pad, 0, len(padded) - 1)] * weight
    energy = np.sum(pulse(np.arange(-pulse.span, pulse.span, 1.0 / 64.0)) ** 2) / 64.0
    sigma = math.sqrt(sps * energy / 10.0 ** (cfg.esn0_db / 10.0) / 2.0)
    signal += sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    composite = eq_taps.CompositePulse(cfg.symbol_rate, cfg.roll_off, cfg.bin_response)
    filtered = np.convolve(signal, eq_taps.mf_taps(cfg.symbol_rate, cfg.roll_off))[:count]
    filtered *= composite.scale * cfg.level * UNIT
    return filtered, offset + eq_taps.MF_CENTER, sps


def recommended_table(cfg):
    if cfg.table is not None:
        return cfg.table
    return eq_taps.pulse_table(cfg.symbol_rate, cfg.roll_off)[:2]


def simulate(cfg):
    """Timing loop on the equalized path; strobe position errors in samples per symbol."""
    rng = np.random.default_rng(cfg.seed)
    symbols = rng.choice([-1.0, 1.0], cfg.symbols + 40)
    z, first, sps = received(cfg, rng, symbols)
    z = z.tolist()
    kp, ki = loop_gains(cfg.symbol_rate) if cfg.loop else (0.0, 0.0)
    interval = sps / 2.0
    params = cfg.params or Params()
    eq = None
    lag = 0
    if cfg.equalizer:
        eq = (cfg.factory or Equalizer)(params, recommended_table(cfg))
        lag = 2 * params.look_ahead
    fixed = getattr(eq, "fixed", None)
    back = params.lag_max
    ahead = params.look_ahead
    width = back + ahead + 1
    decisions = np.zeros(cfg.symbols + 2 * width + 8)
    offset = back + 4

    position = first
    corr = 0.0
    integ = 0.0
    power = 0.0
    pending = []
    y0 = y1 = y2 = 0j
    positions = np.full(cfg.symbols, np.nan)
    limit = len(z) - 4
    block = params.block
    for j in range(2 * cfg.symbols):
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
        if not j & 1:
            decisions[offset + (j >> 1)] = 1.0 if x.real >= 0.0 else -1.0
        position += interval + corr

        k = j - lag
        if k < 0:
            continue
        xk, pk = pending.pop(0)
        phase = k & 1
        n = k >> 1
        if cfg.integer_input:
            xk = complex(round(xk.real), round(xk.imag))
        if eq is not None:
            first_decision = offset + n - back
            window = decisions[first_decision:first_decision + width]
            values = eq.matrix[phase] @ window
            y = xk - values[0]
            e = xk - values[1]
            if fixed:
                y = complex(round(y.real), round(y.imag))
                e = complex(round(e.real * fixed) / fixed, round(e.imag * fixed) / fixed)
            if n >= cfg.adapt_from:
                eq.errors[phase].append(e)
                eq.indices[phase].append(first_decision)
                if not phase:
                    eq.on_count += 1
                    if eq.on_count == block:
                        eq.on_count = 0
                        eq.block_end(decisions, n)
        else:
            y = xk
        y0, y1, y2 = y1, y2, y
        if phase:
            continue
        positions[n] = pk - (first + n * sps)
        magnitude = y.real * y.real + y.imag * y.imag
        power = magnitude * POWER_LENGTH if n == 0 else power + magnitude - power / POWER_LENGTH
        if n >= 2:
            error = (y0.real - y2.real) * y1.real + (y0.imag - y2.imag) * y1.imag
            error /= power / POWER_LENGTH
            integ += ki * error
            corr = kp * error + integ
    return positions, eq, sps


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


def symbol_ns(symbol_rate):
    return 1.0e9 / symbol_rate


CHECKS = []


def check(name, passed, detail):
    CHECKS.append((name, bool(passed), detail))
    print(f"  {'met   ' if passed else 'MISSED'} {name} ({detail})")


def table_section(out, quick):
    print("\npulse table: recommended words and the read rule")
    rows = []
    for roll_off in (0.25, 0.35):
        for rate in ((2.5e6,) if quick else (1.25e6, 2.5e6, 5.0e6)):
            values, slopes, value_words, slope_words = eq_taps.pulse_table(rate, roll_off)
            plain, _, _, _ = eq_taps.pulse_table(rate, roll_off, bin_response=False)
            pulse = eq_taps.composite(rate, roll_off)
            t = np.linspace(-15.5, 3.0, 2001 if quick else 20001)
            read, read_slope = eq_taps.table_read(values, slopes, t)
            words = eq_taps.word_table(rate, roll_off)
            read_words, _ = eq_taps.table_read(words[0], words[1], t)
            exact = pulse(t)
            row = {"rate": rate, "roll_off": roll_off,
                   "first": [float(v) for v in values[:5]],
                   "words": [int(w) for w in value_words[:5]],
                   "slope_words": [int(w) for w in slope_words[:5]],
                   "bin_effect": float(np.max(np.abs(values - plain))),
                   "read_error": float(np.max(np.abs(read - exact))),
                   "read_rms": float(np.sqrt(np.mean((read - exact) ** 2))),
                   "word_error": float(np.max(np.abs(read_words - exact))),
                   "slope_error": float(np.max(np.abs(read_slope - pulse.slope(t)))),
                   "tail": float(np.max(np.abs(values[248:]))),
                   "max_slope": float(np.max(np.abs(slopes))),
                   "g": {str(x): float(pulse(np.array([x]))[0]) for x in (0.5, 1.0, 1.5, 3.5)}}
            rows.append(row)
            print(f"  {rate / 1e6:4.2f} MBd {roll_off}: read error max {row['read_error']:.2e} "
                  f"RMS {row['read_rms']:.2e}, words {row['word_error']:.2e}, slope "
                  f"{row['slope_error']:.2e}, bin response {row['bin_effect']:.1e}, "
                  f"g(3.5) {row['g']['3.5']:+.4f}, largest slope {row['max_slope']:.3f}")
            check(f"table words in range at {rate / 1e6:g} MBd, {roll_off}",
                  np.all(np.abs(value_words) < 2 ** 19) and np.all(np.abs(slope_words) < 2 ** 18)
                  and value_words[0] == 2 ** 18, f"g_0 word {int(value_words[0])}")
            check(f"table read within 2e-3 of the pulse at {rate / 1e6:g} MBd, {roll_off}",
                  row["read_error"] < 2.0e-3, f"{row['read_error']:.2e}")
    print("  spacing against read error (2.5 MBd, 0.25): " + ", ".join(
        f"1/{steps}: {spacing_error(2.5e6, 0.25, steps):.1e}" for steps in (8, 16, 32)))
    out["table"] = rows
    out["table_spacing"] = {str(s): spacing_error(2.5e6, 0.25, s) for s in (8, 16, 32)}


def spacing_error(rate, roll_off, steps):
    pulse = eq_taps.CompositePulse(rate, roll_off)
    points = np.arange(16 * steps) / steps
    values, slopes = pulse(points), pulse.slope(points)
    t = np.linspace(-15.5, 3.0, 4001)
    read, _ = eq_taps.table_read(values, slopes, t, steps)
    return float(np.max(np.abs(read - eq_taps.composite(rate, roll_off)(t))))


def window_bias(rate, roll_off, delays, phases, window, lag_min=-3, lag_max=15, gain=0.1):
    pulse = eq_taps.composite(rate, roll_off)
    table = eq_taps.pulse_table(rate, roll_off)[:2]
    worst = []
    for delay in delays:
        values = []
        for phase in phases:
            a = gain * np.exp(1j * np.radians(phase))
            taps = eq_taps.echo_taps(table, a, delay, window, lag_min, lag_max)
            values.append(eq_taps.gardner_null(pulse, [(a, delay)], taps) * symbol_ns(rate))
        worst.append(max(values, key=abs))
    return np.array(worst)


def window_section(out, quick):
    print("\nToA bias (ns) left by converged taps at the true echo of 0.1, worst of eight phases")
    delays = np.arange(1.0, 12.51, 0.25)
    if quick:
        delays = np.array([1.0, 1.5, 4.0, 12.5])
    phases = (0, 180) if quick else tuple(range(0, 360, 45))
    rows = []
    for rate in ((2.5e6,) if quick else (1.25e6, 2.5e6, 5.0e6)):
        for roll_off in (0.25, 0.35):
            pulse = eq_taps.composite(rate, roll_off)
            off = []
            for delay in delays:
                off.append(max((eq_taps.gardner_null(pulse, [echo(0.1, delay, ph)]) *
                                symbol_ns(rate) for ph in phases), key=abs))
            row = {"rate": rate, "roll_off": roll_off, "delays": delays.tolist(),
                   "off": off}
            line = f"  {rate / 1e6:4.2f} MBd {roll_off}: off worst {max(np.abs(off)):.3f}"
            for window, lag_min in ((2.0, -3), (3.0, -3), (4.0, -3), (3.0, -2), (3.0, -4)):
                if quick and (window, lag_min) not in ((3.0, -3), (2.0, -3)):
                    continue
                bias = window_bias(rate, roll_off, delays, phases, window, lag_min,
                                   15 if lag_min != -4 else 15)
                key = f"W{window:g}_L{-lag_min}"
                row[key] = bias.tolist()
                line += f", {key} {np.max(np.abs(bias)) * 1000:.1f} ps"
                line += f" (at {delays[np.argmax(np.abs(bias))]:g})"
            print(line)
            rows.append(row)
            if "W3_L3" in row:
                worst = np.max(np.abs(row["W3_L3"]))
                check(f"W = 3, L = 3 leaves under 50 ps at {rate / 1e6:g} MBd, {roll_off}",
                      worst < 0.05, f"{worst * 1000:.1f} ps")
    out["window"] = rows


def short_echo_section(out, quick):
    print("\nToA bias (ns) of an uncancelled echo of 0.1 under one symbol, against phase")
    delays = np.round(np.arange(0.1, 1.01, 0.1), 2)
    phases = tuple(range(0, 360, 45))
    rows = []
    for rate, roll_off in (((2.5e6, 0.25),) if quick else
                           ((2.5e6, 0.25), (2.5e6, 0.35), (5.0e6, 0.25), (1.25e6, 0.25))):
        pulse = eq_taps.composite(rate, roll_off)
        table = []
        print(f"  {rate / 1e6:4.2f} MBd, {roll_off}: delay / phase " +
              " ".join(f"{p:7d}" for p in phases))
        for delay in delays:
            biases = [eq_taps.gardner_null(pulse, [echo(0.1, delay, ph)]) * symbol_ns(rate)
                      for ph in phases]
            table.append(biases)
            print(f"    {delay:4.1f} " + " ".join(f"{b:+7.2f}" for b in biases))
        rows.append({"rate": rate, "roll_off": roll_off, "delays": delays.tolist(),
                     "phases": list(phases), "bias": table})
    out["short_echo"] = rows
    worst = max(abs(b) for b in rows[0]["bias"][4])
    check("uncancelled echo of 0.1 at 0.5 symbol biases the ToA by 10 to 15 ns at 2.5 MBd",
          10.0 < worst < 15.0, f"{worst:.2f} ns")


def loop_gains_of(params, rate, roll_off):
    """Gain per block of each parameter loop, a unit pulse and the estimate's own level."""
    values, slopes = eq_taps.pulse_table(rate, roll_off)[:2]
    engine = Engine(params, (values, slopes))
    fast = params.fast_shift if params.fast_blocks else 0
    gains = []
    for tau in np.arange(1.0, 12.51, 0.25):
        t = engine.where - tau
        v, s = engine.read(t)
        used = t <= params.window
        gains.append((np.sum(v[used] ** 2), np.sum(s[used] ** 2)))
    b = params.block
    g2 = min(g for g, _ in gains)
    s2 = (min(s for _, s in gains), max(s for _, s in gains))
    timing = None
    if params.step_timing is None or params.step_timing >= 0:
        step = params.step_ref if params.step_timing is None else params.step_timing
        timing = b * np.sum(engine.ref_slope ** 2) * 2.0 ** -step
    return {"amp": b * np.sum(engine.ref_value ** 2) * 2.0 ** -params.step_ref,
            "timing": timing,
            "gain": b * g2 * 2.0 ** -params.step_gain,
            "gain_fast": b * g2 * 2.0 ** -(params.step_gain - fast),
            "delay": [b * s2[0] * 2.0 ** -params.step_delay,
                      2 * b * s2[1] * 2.0 ** -params.step_delay],
            "delay_fast": [b * s2[0] * 2.0 ** -(params.step_delay - fast),
                           2 * b * s2[1] * 2.0 ** -(params.step_delay - fast)]}


def loop_gain_section(out, params):
    print("\nloop gains per block; with the one-block update delay a loop is stable below 1")
    specified = Params(step_gain=11, step_delay=9, step_ref=7, step_timing=None,
                       fast_blocks=16, warm_blocks=0)
    rows = {}
    for name, chosen in (("specified", specified), ("chosen", params)):
        for rate in (1.25e6, 2.5e6, 5.0e6):
            for roll_off in (0.25, 0.35):
                row = loop_gains_of(chosen, rate, roll_off)
                rows[f"{name}_{rate:g}_{roll_off}"] = row
                timing = "none" if row["timing"] is None else f"{row['timing']:.3f}"
                print(f"  {name:9s} {rate / 1e6:4.2f} MBd {roll_off}: A {row['amp']:.3f}, b "
                      f"{timing}, a {row['gain']:.4f} (fast {row['gain_fast']:.4f}), tau "
                      f"{row['delay'][0]:.3f} to {row['delay'][1]:.3f} (fast "
                      f"{row['delay_fast'][0]:.3f} to {row['delay_fast'][1]:.3f})")
                if name == "chosen":
                    largest = max([row["amp"], row["gain_fast"], row["delay_fast"][1]] +
                                  ([row["timing"]] if row["timing"] is not None else []))
                    check(f"chosen steps stable at {rate / 1e6:g} MBd, {roll_off}",
                          largest < 1.0, f"largest loop gain {largest:.3f}")
    out["loop_gains"] = rows
    return rows


# vectorized search on fixed timing: the equalizer's output is its input while a = 0


def fixed_interpolants(cfg, rng, symbols, timing=0.0):
    z, first, sps = received(cfg, rng, symbols)
    count = len(symbols) - 30
    position = first + timing * sps + np.arange(2 * count) * sps / 2.0
    base = np.floor(position).astype(np.int64)
    mu = position - base
    w0 = -mu * (mu - 1.0) * (mu - 2.0) / 6.0
    w1 = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0
    w2 = -(mu + 1.0) * mu * (mu - 2.0) / 2.0
    w3 = (mu + 1.0) * mu * (mu - 1.0) / 6.0
    x = w0 * z[base - 1] + w1 * z[base] + w2 * z[base + 1] + w3 * z[base + 2]
    return x[0::2], x[1::2]


def block_correlations(cfg, params, engine, rng, symbols, timing=0.0):
    """Per block and lag: sums of x d, of the reference row and of its slope row times d."""
    on, mid = fixed_interpolants(cfg, rng, symbols, timing)
    d = np.where(on.real >= 0.0, 1.0, -1.0)
    lags = np.arange(params.lag_min, params.lag_max + 1)
    nl = len(lags)
    back = params.lag_max + 2
    block = params.block
    blocks = (len(d) - back - 2) // block
    ref = engine.ref_value.reshape(2, nl)
    slope = engine.ref_slope.reshape(2, nl)
    cx = np.zeros((blocks, 2 * nl), dtype=complex)
    cr = np.zeros((blocks, 2 * nl))
    cu = np.zeros((blocks, 2 * nl))
    for phase, x in ((0, on), (1, mid)):
        start = back - phase
        n = start + np.arange(blocks * block)
        r = np.zeros(len(n))
        u = np.zeros(len(n))
        for i, lag in enumerate(lags):
            dl = d[np.clip(n - lag, 0, len(d) - 1)]
            r += ref[phase, i] * dl
            u += slope[phase, i] * dl
        for i, lag in enumerate(lags):
            dl = d[np.clip(n - lag, 0, len(d) - 1)]
            column = phase * nl + i
            cx[:, column] = (x[n] * dl).reshape(blocks, block).sum(axis=1)
            cr[:, column] = (r * dl).reshape(blocks, block).sum(axis=1)
            cu[:, column] = (u * dl).reshape(blocks, block).sum(axis=1)
    return cx, cr, cu


def search_run(engine, cx, cr, cu, clear_every=None):
    """Engine fold over the blocks with a = 0; each window's peak, detection and starts.

    A start is counted and the search goes on, so that every window is scored.
    """
    est = Estimate(len(engine.search_lags), engine.p.warm_blocks)
    fresh = copy.deepcopy(est)
    used = (0.0, 0.0)
    queue = [(0.0, 0.0), (0.0, 0.0)]
    windows = []
    starts = []
    for m in range(len(cx)):
        if clear_every and m % clear_every == 0:
            est = copy.deepcopy(fresh)
            queue = [(0.0, 0.0), (0.0, 0.0)]
        amp, timing = queue[0]
        sums = cx[m] - amp * cr[m] - timing * cu[m]
        new = engine.update(est, sums)
        if new.window_peak is not None:
            windows.append((m,) + new.window_peak)
        if new.started:
            starts.append((m, new.tau, new.a))
            new.state = NO_ECHO
            new.a = 0j
        queue = [queue[1], (new.amp, new.timing)]
        est = new
    return windows, starts


def noise_correlation(rate, roll_off, count=4096):
    """Correlation of the interpolants' noise at half-symbol lags, white noise at the bin
    rate through the matched filter and the cubic interpolator, averaged over the phases."""
    taps = eq_taps.mf_taps(rate, roll_off)
    sample = np.correlate(taps, taps, mode="full")
    centre = len(taps) - 1
    sps = eq_taps.BIN_RATE / rate
    position = 100.0 + 0.37 + np.arange(count + 64) * sps / 2.0
    base = np.floor(position).astype(np.int64)
    mu = position - base
    weights = np.stack([-mu * (mu - 1.0) * (mu - 2.0) / 6.0,
                        (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0,
                        -(mu + 1.0) * mu * (mu - 2.0) / 2.0,
                        (mu + 1.0) * mu * (mu - 1.0) / 6.0], axis=1)
    result = []
    for lag in range(48):
        total = np.zeros(count)
        for i in range(4):
            for k in range(4):
                gap = base[lag:lag + count] + k - base[:count] - i
                inside = np.abs(gap) <= centre
                total += np.where(inside, weights[:count, i] * weights[lag:lag + count, k] *
                                  sample[np.clip(gap + centre, 0, len(sample) - 1)], 0.0)
        result.append(total.mean())
    result = np.array(result)
    return result / result[0]


def gaussian_search(params, engine, rate, roll_off, draws, rng):
    """Window detection statistics from the noise correlation of the search sums alone."""
    lags = engine.search_lags
    rho = noise_correlation(rate, roll_off)
    corr = rho[np.abs(lags[:, None] - lags[None, :])]
    root = np.linalg.cholesky(corr + 1e-12 * np.eye(len(lags)))
    hits = np.zeros(len(lags))
    total = 0
    chunk = 200000
    while total < draws:
        size = min(chunk, draws - total)
        noise = (rng.standard_normal((size, len(lags))) +
                 1j * rng.standard_normal((size, len(lags)))) @ root.T
        q = np.abs(noise) ** 2
        peak = np.argmax(q, axis=1)
        rows = np.arange(size)
        noise_sum = q.sum(axis=1) - q[rows, peak]
        noise_sum -= np.where(peak > 0, q[rows, np.maximum(peak - 1, 0)], 0.0)
        noise_sum -= np.where(peak < len(lags) - 1,
                              q[rows, np.minimum(peak + 1, len(lags) - 1)], 0.0)
        hit = q[rows, peak] * 2.0 ** params.threshold_fraction >= params.threshold * noise_sum
        np.add.at(hits, peak[hit], 1)
        total += size
    per_lag = hits / total
    pair = 0.0
    for i in range(len(lags)):
        pair += per_lag[i] * per_lag[max(i - 1, 0):i + 2].sum()
    return float(per_lag.sum()), float(pair), corr[0, 1]


def windows_per_hour(params, rate):
    return 3600.0 * rate / (params.search_blocks * params.block)


def search_section(out, quick):
    print("\nsearch on a clean channel at 6 dB, 5 MBd: threshold statistics and simulation")
    rate, roll_off = 5.0e6, 0.25
    rng = np.random.default_rng(7)
    rows = []
    draws = 200000 if quick else 4000000
    symbols = 120000 if quick else 2000000
    results = {}
    for threshold in (1024, 2048, 3120, 4096):
        params = Params(threshold=threshold)
        engine = Engine(params, eq_taps.pulse_table(rate, roll_off)[:2])
        p_window, p_pair, rho = gaussian_search(params, engine, rate, roll_off, draws, rng)
        results[threshold] = (p_window, p_pair)
        rows.append({"threshold": threshold, "computed_window": p_window,
                     "computed_pair": p_pair, "rate_per_hour": p_pair *
                     windows_per_hour(params, rate)})
    print(f"  adjacent-lag noise correlation {rho:.3f}")
    params = Params()
    engine = Engine(params, eq_taps.pulse_table(rate, roll_off)[:2])
    cfg = Config(symbol_rate=rate, roll_off=roll_off, esn0_db=6.0)
    collected = {t: [0, 0, 0] for t in results}
    done = 0
    chunk = 60000 if quick else 200000
    while done < symbols:
        data = rng.choice([-1.0, 1.0], chunk + 60)
        cx, cr, cu = block_correlations(cfg, params, engine, rng, data)
        for threshold in results:
            engine.p = Params(threshold=threshold)
            windows, starts = search_run(engine, cx, cr, cu)
            steady = [w for w in windows[2:]]
            collected[threshold][0] += len(steady)
            collected[threshold][1] += sum(1 for w in steady if w[2])
            collected[threshold][2] += sum(1 for s in starts if s[0] >= 2 * params.search_blocks)
        engine.p = params
        done += chunk
    for row in rows:
        t = row["threshold"]
        windows, hits, starts = collected[t]
        row.update({"windows": windows, "hits": hits, "starts": starts,
                    "simulated_window": hits / max(windows, 1)})
        print(f"  T = {t:5d}: computed window detection {row['computed_window']:.2e}, two-window "
              f"start {row['computed_pair']:.2e} ({row['rate_per_hour']:.3g} per hour); "
              f"simulated {hits} detections and {starts} starts in {windows} windows")
    out["search"] = rows
    low = rows[0]
    expected = low["computed_window"] * low["windows"]
    spread = max(3.0 * math.sqrt(expected), 0.3 * expected)
    check("clean-channel detections at T = 1024 agree with the threshold statistics",
          abs(low["hits"] - expected) <= spread + 3,
          f"{low['hits']} simulated against {expected:.1f} computed")
    chosen = next(r for r in rows if r["threshold"] == 3120)
    expected = chosen["computed_window"] * chosen["windows"]
    check("clean-channel detections at T = 3120 within the statistics' bound",
          chosen["hits"] <= expected + 4.0 * math.sqrt(expected) + 3,
          f"{chosen['hits']} in {chosen['windows']} windows against {expected:.2f}")
    check("false starts per hour at 6 dB, 5 MBd, below one", chosen["rate_per_hour"] < 1.0,
          f"{chosen['rate_per_hour']:.3g} per hour")


def detection_section(out, quick):
    print("\nprobability of a track started by the end of the second window, echo of 0.1, 6 dB")
    rows = []
    trials = 40 if quick else 300
    cases = [(5.0e6, 5.0, 0)] if quick else [
        (2.5e6, 1.0, 0), (2.5e6, 1.5, 0), (2.5e6, 1.5, 180), (2.5e6, 2.5, 90), (2.5e6, 4.0, 0),
        (2.5e6, 6.3, 45), (2.5e6, 12.5, 0), (5.0e6, 5.0, 0), (5.0e6, 5.0, 180),
        (1.25e6, 1.25, 0)]
    params = Params()
    rng = np.random.default_rng(11)
    for rate, delay, phase in cases:
        cfg = Config(symbol_rate=rate, esn0_db=6.0, echoes=(echo(0.1, delay, phase),))
        pulse = eq_taps.composite(rate, 0.25)
        timing = eq_taps.gardner_null(pulse, cfg.echoes)
        engine = Engine(params, eq_taps.pulse_table(rate, 0.25)[:2])
        blocks_per_trial = 2 * params.search_blocks + params.warm_blocks
        found = 0
        close = 0
        done = 0
        while done < trials:
            batch = min(50, trials - done)
            data = rng.choice([-1.0, 1.0], batch * blocks_per_trial * params.block + 100)
            cx, cr, cu = block_correlations(cfg, params, engine, rng, data, timing)
            usable = (len(cx) // blocks_per_trial) * blocks_per_trial
            _, starts = search_run(engine, cx[:usable], cr[:usable], cu[:usable],
                                   clear_every=blocks_per_trial)
            for m, tau, a in starts:
                found += 1
                close += abs(tau - delay) <= 0.5
            done += usable // blocks_per_trial
        rows.append({"rate": rate, "delay": delay, "phase": phase, "trials": done,
                     "found": found, "close": close})
        print(f"  {rate / 1e6:4.2f} MBd, {delay:5.2f} symbols, {phase:3d} deg: {found} of {done} "
              f"started, {close} within half a symbol")
    out["detection"] = rows
    worst = min(r["close"] / r["trials"] for r in rows)
    if not quick:
        cold = Params(warm_blocks=0)
        for rate, delay, phase in ((2.5e6, 1.5, 0), (2.5e6, 4.0, 0), (5.0e6, 5.0, 0)):
            cfg = Config(symbol_rate=rate, esn0_db=6.0, echoes=(echo(0.1, delay, phase),))
            timing = eq_taps.gardner_null(eq_taps.composite(rate, 0.25), cfg.echoes)
            engine = Engine(cold, eq_taps.pulse_table(rate, 0.25)[:2])
            per = 2 * cold.search_blocks
            data = rng.choice([-1.0, 1.0], trials * per * cold.block + 100)
            cx, cr, cu = block_correlations(cfg, cold, engine, rng, data, timing)
            usable = (len(cx) // per) * per
            _, starts = search_run(engine, cx[:usable], cr[:usable], cu[:usable],
                                   clear_every=per)
            close = sum(abs(tau - delay) <= 0.5 for _, tau, _ in starts)
            print(f"  without the warm-up, {rate / 1e6:4.2f} MBd, {delay:5.2f} symbols, {phase:3d} "
                  f"deg: {close} of {usable // per}")
            rows.append({"rate": rate, "delay": delay, "phase": phase, "warm": 0,
                         "trials": usable // per, "close": int(close)})
    check("echo of 0.1 found within two windows at 6 dB with probability at least 0.75",
          worst >= 0.75, f"worst {worst:.3f}")


def run_pair(fields, settle, epochs, measure_from=None):
    """ToA per epoch with the equalizer on and off on the same noise, and the channel."""
    symbols = fields.get("symbols")
    on_cfg = Config(**fields)
    errors_on, eq, _ = simulate(on_cfg)
    off_cfg = Config(**dict(fields, equalizer=False))
    errors_off, _, _ = simulate(off_cfg)
    start = measure_from
    if start is None:
        start = on_cfg.adapt_from + settle
        if eq.starts:
            start = max(start, eq.starts[-1] + settle)
    on = epoch_toa(errors_on, start, epochs)
    off = epoch_toa(errors_off, start, epochs)
    return on, off, eq, start


def harm_section(out, quick, params):
    print("\nno harm: no echo, ToA with the equalizer adapting against off, same noise")
    rows = []
    epochs = 40 if quick else 160
    cases = [(2.5e6, 0.25, 20.0)] if quick else [
        (r, a, e) for r, a in ((2.5e6, 0.25), (2.5e6, 0.35), (1.25e6, 0.25), (5.0e6, 0.25))
        for e in (10.0, 20.0)]
    for rate, roll_off, esn0 in cases:
        settle = SETTLE
        symbols = 1000 + settle + epochs * EPOCH + 300
        fields = dict(symbol_rate=rate, roll_off=roll_off, esn0_db=esn0, symbols=symbols,
                      params=params, seed=int(esn0) + int(rate / 1e5))
        on, off, eq, _ = run_pair(fields, settle, epochs, measure_from=1000 + settle)
        ratio = on.std() / off.std()
        moved = on.mean() - off.mean()
        se = off.std() / math.sqrt(len(off))
        states = sorted(set(b[5] for b in eq.blocks))
        rows.append({"rate": rate, "roll_off": roll_off, "esn0": esn0, "epochs": len(on),
                     "off": [off.mean(), off.std()], "on": [on.mean(), on.std()],
                     "starts": len(eq.starts), "states": states,
                     "adapted": symbols - 1000,
                     "amp": eq.est.amp / UNIT, "timing": eq.est.timing / UNIT,
                     "detections": sum(1 for w in eq.windows if w[2]),
                     "windows": len(eq.windows)})
        print(f"  {rate / 1e6:4.2f} MBd {roll_off} {esn0:4.0f} dB: off {off.mean():+.3f}/"
              f"{off.std():.3f} ns, on {on.mean():+.3f}/{on.std():.3f} ns, ratio {ratio:.3f}, "
              f"moved {moved:+.4f} (3 SE {3 * se:.3f}), {len(eq.starts)} starts, "
              f"{rows[-1]['detections']} detections in {len(eq.windows)} windows, "
              f"A {eq.est.amp / UNIT:.4f}, b {eq.est.timing / UNIT:+.5f}")
        name = f"no harm {rate / 1e6:g} MBd {roll_off} {esn0:g} dB"
        check(f"{name}: RMS ratio at most 1.1", ratio <= 1.1, f"{ratio:.3f}")
        check(f"{name}: mean moved under 3 SE", abs(moved) < 3 * se,
              f"{moved:+.4f} ns against {3 * se:.4f} ns")
        check(f"{name}: no track started over {symbols - 1000} adapted symbols",
              not eq.starts, f"{len(eq.starts)} starts")
    out["no_harm"] = rows


def echo_section(out, quick, params):
    print("\necho removal: one echo of 0.1, ToA against the truth after the settle count")
    rows = []
    epochs = 40 if quick else 200
    cases = [(2.5e6, 1.5, 0, 20.0, 0.25)] if quick else [
        (r, d, ph, e, 0.25) for r, d in ((2.5e6, 1.5), (2.5e6, 2.5), (2.5e6, 4.0), (5.0e6, 5.0))
        for ph in (0, 90, 180, 270) for e in (10.0, 20.0)] + [
        (2.5e6, d, ph, 20.0, 0.35) for d in (1.5, 4.0) for ph in (0, 180)]
    settle = SETTLE
    for index, (rate, delay, phase, esn0, roll_off) in enumerate(cases):
        symbols = 1000 + 2200 + settle + epochs * EPOCH + 300
        fields = dict(symbol_rate=rate, roll_off=roll_off, esn0_db=esn0, symbols=symbols,
                      params=params,
                      echoes=(echo(0.1, delay, phase),), seed=500 + index)
        on, off, eq, start = run_pair(fields, settle, epochs)
        clean_cfg = dict(fields, echoes=(), equalizer=False)
        clean = epoch_toa(simulate(Config(**clean_cfg))[0], start, epochs)
        se = on.std() / math.sqrt(max(len(on), 1))
        limit = max(3.0 * se, 0.05)
        ratio = on.std() / clean.std()
        a, tau = eq.est.a / UNIT, eq.est.tau
        row = {"rate": rate, "delay": delay, "phase": phase, "esn0": esn0, "epochs": len(on),
               "roll_off": roll_off, "on": [on.mean(), on.std()], "off": [off.mean(), off.std()],
               "clean": [clean.mean(), clean.std()], "limit": limit,
               "start": eq.starts[0] if eq.starts else None, "starts": len(eq.starts),
               "a": [a.real, a.imag], "tau": tau, "state": eq.est.state}
        rows.append(row)
        print(f"  {rate / 1e6:3.1f} MBd {roll_off} {delay:4.1f} sym {phase:3d} deg {esn0:3.0f} dB: off "
              f"{off.mean():+7.3f}, on {on.mean():+.4f}/{on.std():.3f} ns (limit {limit:.3f}), "
              f"RMS/clean {ratio:.3f}, track at {row['start']}, a {abs(a):.4f} "
              f"{np.degrees(np.angle(a)):+6.1f} deg, tau {tau:.3f}")
        name = f"echo {delay:g} symbols at {rate / 1e6:g} MBd, {roll_off}, {phase} deg, {esn0:g} dB"
        check(f"{name}: mean within the limit", len(on) > 0 and abs(on.mean()) <= limit,
              f"{on.mean():+.4f} ns against {limit:.3f} ns")
        check(f"{name}: RMS within 1.25 of the clean channel's", ratio <= 1.25, f"{ratio:.3f}")
    out["echo"] = rows


def convergence_section(out, quick, params):
    print("\nconvergence from a clear: residual and distances at 5,000 adapted symbols")
    rows = []
    cases = [(2.5e6, 2.5, 0, 20.0, 1.0)] if quick else [
        (r, d, ph, e, lv) for r, d, ph in ((2.5e6, 1.5, 0), (2.5e6, 2.5, 90), (2.5e6, 4.0, 180),
                                           (5.0e6, 5.0, 270), (2.5e6, 12.0, 45))
        for e in (6.0, 10.0, 20.0) for lv in (1.0, 0.1)]
    seeds = (1,) if quick else (1, 2)
    for rate, delay, phase, esn0, level in cases:
        for seed in seeds:
            fields = dict(symbol_rate=rate, esn0_db=esn0, level=level, symbols=6200,
                          params=params, echoes=(echo(0.1, delay, phase),),
                          seed=900 + seed + int(delay * 10) + int(esn0))
            cfg = Config(**fields)
            _, eq, _ = simulate(cfg)
            at = [b for b in eq.blocks if b[0] <= cfg.adapt_from + 5000][-1]
            a = at[1] / (UNIT * level)
            tau = at[2]
            pulse = eq_taps.composite(rate, 0.25)
            table = recommended_table(cfg)
            truth = cfg.echoes[0]
            if at[5] in (TRACKING, LIMIT):
                taps = eq_taps.echo_taps(table, a, tau, params.window)
                residual = 10 * math.log10(eq_taps.residual_power(pulse, [truth], taps))
            else:
                residual = 0.0
            gain_distance = abs(a - truth[0]) / abs(truth[0])
            delay_distance = tau - delay
            start = eq.starts[0] - cfg.adapt_from if eq.starts else None
            rows.append({"rate": rate, "delay": delay, "phase": phase, "esn0": esn0,
                         "level": level, "seed": seed, "residual": residual,
                         "gain_distance": gain_distance, "delay_distance": delay_distance,
                         "start": start, "state": at[5]})
            print(f"  {rate / 1e6:3.1f} MBd {delay:4.1f} sym {phase:3d} deg {esn0:3.0f} dB level "
                  f"{level:4.2f}: track at {start}, residual {residual:6.1f} dB, gain "
                  f"{gain_distance:.3f}, delay {delay_distance:+.4f} symbols")
            name = (f"convergence {delay:g} symbols {phase} deg {esn0:g} dB level {level:g} "
                    f"seed {seed}")
            check(f"{name}: residual 20 dB below the echo by 5,000 symbols", residual <= -20.0,
                  f"{residual:.1f} dB")
    out["convergence"] = rows
    for esn0 in sorted(set(r["esn0"] for r in rows)):
        chosen = [r for r in rows if r["esn0"] == esn0]
        print(f"  {esn0:4.0f} dB: {sum(r['residual'] <= -20.0 for r in chosen)} of {len(chosen)} "
              f"at least 20 dB down, median {np.median([r['residual'] for r in chosen]):.1f} dB, "
              f"largest distances gain {max(r['gain_distance'] for r in chosen):.3f} of the "
              f"echo, delay {max(abs(r['delay_distance']) for r in chosen):.4f} symbols")
    engine = Engine(params, eq_taps.pulse_table(2.5e6, 0.25)[:2])
    power = float(np.sum(engine.ref_value ** 2))
    symbols = 5000 - (2 * params.search_blocks + params.warm_blocks + 1) * params.block
    bound = {}
    for esn0 in (6.0, 10.0, 20.0):
        noise = 10.0 ** (-esn0 / 10.0)
        mean = 1.5 * noise / (symbols * 0.01 * power)
        bound[esn0] = (10 * math.log10(mean), 10 * math.log10(mean * 7.81 / 3.0))
    print(f"  least-squares bound from the {symbols} symbols after the search: mean and 95th "
          "percentile residual " + ", ".join(f"{m:.1f} and {q:.1f} dB at {e:g} dB"
                                              for e, (m, q) in bound.items()))
    out["convergence_bound"] = {str(e): v for e, v in bound.items()}


def settle_section(out, quick, params):
    print("\nToA bias (ns) of the estimate in use against symbols since the track started, "
          "40 dB, start offsets of a quarter symbol, mean of three seeds")
    rows = []
    marks = (1000, 2000, 3000, 4000, 5000, 6000, 8000, 10000, 12000, 14000)
    runs = [(2.5e6, 2.75)] if quick else [(2.5e6, 1.75), (2.5e6, 2.75), (2.5e6, 4.25),
                                          (5.0e6, 5.25)]
    seeds = (1,) if quick else (1, 2, 3)
    for rate, delay in runs:
        for phase in ((0,) if quick else (0, 180)):
            curves = []
            for seed in seeds:
                cfg = Config(symbol_rate=rate, esn0_db=40.0, symbols=3500 + marks[-1] + EPOCH,
                             params=params, echoes=(echo(0.1, delay, phase),),
                             seed=1300 + phase + 17 * seed)
                _, eq, _ = simulate(cfg)
                if not eq.starts:
                    continue
                start = eq.starts[0]
                pulse = eq_taps.composite(rate, 0.25)
                table = recommended_table(cfg)
                curve = []
                for mark in marks:
                    block = [b for b in eq.blocks if b[0] <= start + mark][-1]
                    taps = eq_taps.echo_taps(table, block[1] / UNIT, block[2], params.window)
                    curve.append(eq_taps.gardner_null(pulse, cfg.echoes, taps) *
                                 symbol_ns(rate))
                curves.append(curve)
            mean = np.mean(curves, axis=0).tolist() if curves else None
            rows.append({"rate": rate, "delay": delay, "phase": phase, "marks": list(marks),
                         "bias": mean, "runs": len(curves)})
            if mean is not None:
                print(f"  {rate / 1e6:3.1f} MBd {delay:5.2f} sym {phase:3d} deg: " +
                      ", ".join(f"{m}: {b:+.3f}" for m, b in zip(marks, mean)))
    worst = []
    for i, mark in enumerate(marks):
        values = [abs(r["bias"][i]) for r in rows if r["bias"] is not None]
        worst.append(max(values) if values else float("nan"))
    print("  worst: " + ", ".join(f"{m}: {w:.3f}" for m, w in zip(marks, worst)))
    out["settle"] = {"rows": rows, "marks": list(marks), "worst": worst}
    index = marks.index(SETTLE)
    check(f"mean ToA bias of the estimate within 50 ps {SETTLE} symbols after the track starts",
          worst[index] <= 0.05, f"{worst[index]:.3f} ns")


def special_section(out, quick, params):
    print("\nrange ends, outside the range and two echoes: 20 dB, 2.5 MBd")
    rows = []
    epochs = 30 if quick else 120
    cases = [("0.5 symbol", (echo(0.1, 0.5, 0),))] if quick else [
        ("1.0 symbol", (echo(0.1, 1.0, 0),)), ("1.0 symbol", (echo(0.1, 1.0, 180),)),
        ("12.5 symbols", (echo(0.1, 12.5, 0),)), ("12.5 symbols", (echo(0.1, 12.5, 90),)),
        ("0.5 symbol", (echo(0.1, 0.5, 0),)), ("0.5 symbol", (echo(0.1, 0.5, 90),)),
        ("0.5 symbol", (echo(0.1, 0.5, 180),)),
        ("14 symbols", (echo(0.1, 14.0, 0),)), ("14 symbols", (echo(0.1, 14.0, 180),)),
        ("two echoes", (echo(0.1, 2.5, 0), echo(0.05, 6.0, 90))),
        ("two echoes", (echo(0.1, 4.0, 180), echo(0.05, 1.5, 0))),
        ("two echoes", (echo(0.05, 3.0, 0), echo(0.1, 9.0, 270)))]
    pulse = eq_taps.composite(2.5e6, 0.25)
    table = eq_taps.pulse_table(2.5e6, 0.25)[:2]
    for index, (name, echoes) in enumerate(cases):
        symbols = 1000 + 2200 + SETTLE + epochs * EPOCH + 300
        fields = dict(symbol_rate=2.5e6, esn0_db=20.0, symbols=symbols, params=params,
                      echoes=echoes, seed=1700 + index)
        on, off, eq, start = run_pair(fields, SETTLE, epochs,
                                      measure_from=1000 + 2200 + SETTLE)
        off_bias = eq_taps.gardner_null(pulse, list(echoes)) * symbol_ns(2.5e6)
        strong = max(echoes, key=lambda e: abs(e[0]))
        weak = [e for e in echoes if e is not strong]
        expected = None
        if weak:
            taps = eq_taps.echo_taps(table, strong[0], strong[1])
            expected = eq_taps.gardner_null(pulse, list(echoes), taps) * symbol_ns(2.5e6)
        a, tau = eq.est.a / UNIT, eq.est.tau
        taus = [b[2] for b in eq.blocks[-40:] if b[5] in (TRACKING, LIMIT)]
        row = {"case": name, "echoes": [[abs(g), float(np.degrees(np.angle(g))), d]
                                        for g, d in echoes],
               "on": [on.mean(), on.std()], "off": [off.mean(), off.std()],
               "analytic_off": off_bias, "analytic_strong_only": expected,
               "starts": len(eq.starts), "ends": len(eq.ends), "state": eq.est.state,
               "a": [abs(a), float(np.degrees(np.angle(a)))], "tau": tau,
               "tau_spread": float(np.ptp(taus)) if taus else None}
        rows.append(row)
        print(f"  {name:12s} " + " + ".join(f"{abs(g):.2f} at {d:g} ({np.degrees(np.angle(g)):.0f})"
                                            for g, d in echoes) +
              f": off {off.mean():+.3f} ns (analytic {off_bias:+.3f}), on {on.mean():+.3f}/"
              f"{on.std():.3f} ns, state {STATE_NAMES[eq.est.state]}, {len(eq.starts)} starts, "
              f"{len(eq.ends)} ends, a {abs(a):.4f} at {tau:.3f}" +
              (f", strong echo cancelled alone {expected:+.3f} ns" if expected is not None else ""))
        if name in ("1.0 symbol", "12.5 symbols"):
            check(f"echo at {name}, {row['echoes'][0][1]:.0f} deg: mean within 50 ps",
                  abs(on.mean()) <= max(0.05, 3 * on.std() / math.sqrt(len(on))),
                  f"{on.mean():+.4f} ns")
        elif name in ("0.5 symbol", "14 symbols"):
            worse = abs(on.mean()) <= abs(off.mean()) + max(0.05, 3 * on.std() /
                                                            math.sqrt(len(on)))
            check(f"echo at {name}, {row['echoes'][0][1]:.0f} deg: stable, bias not worsened",
                  worse and row["starts"] <= 3, f"on {on.mean():+.3f}, off {off.mean():+.3f} ns, "
                  f"{row['starts']} starts")
        else:
            check(f"{name}: the stronger echo tracked and stable",
                  abs(tau - strong[1]) < 0.25 and row["starts"] == 1,
                  f"tau {tau:.3f} for {strong[1]:g}, {row['starts']} starts")
    if not quick:
        for index, (name, echoes) in enumerate((("0.5 symbol", (echo(0.1, 0.5, 0),)),
                                               ("14 symbols", (echo(0.1, 14.0, 0),)))):
            loose = Params(**dict(params.__dict__, start_floor=False))
            symbols = 1000 + 2200 + SETTLE + epochs * EPOCH + 300
            _, eq, _ = simulate(Config(symbol_rate=2.5e6, esn0_db=20.0, symbols=symbols,
                                       params=loose, echoes=echoes, seed=1800 + index))
            gains = [abs(w[3]) ** 0.5 * 2.0 ** -loose.start_shift / UNIT for w in eq.windows
                     if w[2]]
            print(f"  {name} without the start floor: {len(eq.starts)} starts and "
                  f"{len(eq.ends)} ends in {symbols - 1000} adapted symbols, start gains "
                  f"{min(gains, default=0):.3f} to {max(gains, default=0):.3f}")
            rows.append({"case": name, "start_floor": False, "starts": len(eq.starts),
                         "ends": len(eq.ends), "symbols": symbols - 1000})
    out["special"] = rows


def decay_section(out, quick, params):
    print("\nforced false start on a clean channel: a = 0.022 at 3.4 symbols written, 20 dB")
    rows = []
    for esn0 in ((20.0,) if quick else (6.0, 20.0)):
        cfg = Config(esn0_db=esn0, symbols=6000, params=params, seed=41)

        def factory(p, table):
            eq = Equalizer(p, table)
            eq.write(a=-0.022 * UNIT, tau=3.4, amp=UNIT, state=TRACKING)
            return eq

        cfg.factory = factory
        _, eq, _ = simulate(cfg)
        end = eq.ends[0] - cfg.adapt_from if eq.ends else None
        rows.append({"esn0": esn0, "end": end, "starts": len(eq.starts)})
        print(f"  {esn0:4.0f} dB: track ended after {end} adapted symbols, "
              f"{len(eq.starts)} later starts")
        check(f"forced false start at {esn0:g} dB ends within 2,000 symbols",
              end is not None and end <= 2000, f"{end}")
    out["decay"] = rows


def step_section(out, quick):
    print("\nstep variants: residual at 5,000 adapted symbols, four echoes and two seeds each")
    rows = []
    variants = [("chosen", {}), ("Sa 11", {"step_gain": 11}), ("Sa 13", {"step_gain": 13}),
                ("St 9", {"step_delay": 9}), ("St 11", {"step_delay": 11}),
                ("St 12", {"step_delay": 12}), ("St 14", {"step_delay": 14}),
                ("Sr 8", {"step_ref": 8}),
                ("timing term, Sr 7", {"step_timing": None}),
                ("timing term, Sr 9", {"step_timing": None, "step_ref": 9}),
                ("fast start 16, 2", {"fast_blocks": 16}),
                ("B 16", {"block": 16, "search_blocks": 64}),
                ("B 64", {"block": 64, "search_blocks": 16})]
    cases = [(2.5e6, 1.5, 0), (2.5e6, 2.5, 90), (2.5e6, 4.0, 180), (5.0e6, 5.0, 270)]
    if quick:
        variants = variants[:1]
        cases = cases[:1]
    for name, fields in variants:
        params = Params(**fields)
        row = {"variant": name}
        for esn0 in (6.0, 10.0):
            residuals, gains, delays, swings, timing = [], [], [], [], []
            for rate, delay, phase in cases:
                for seed in (1, 2):
                    cfg = Config(symbol_rate=rate, esn0_db=esn0, symbols=6200, params=params,
                                 echoes=(echo(0.1, delay, phase),),
                                 seed=2100 + seed + int(delay * 10))
                    with np.errstate(all="ignore"):
                        _, eq, _ = simulate(cfg)
                    timing.append(max(abs(b[4] / b[3]) if b[3] else 0.0 for b in eq.blocks))
                    at = [b for b in eq.blocks if b[0] <= cfg.adapt_from + 5000][-1]
                    a = at[1] / UNIT
                    residual = 0.0
                    if at[5] in (TRACKING, LIMIT) and np.isfinite(a) and np.isfinite(at[2]):
                        taps = eq_taps.echo_taps(recommended_table(cfg), a, at[2],
                                                 params.window)
                        residual = 10 * math.log10(eq_taps.residual_power(
                            eq_taps.composite(rate, 0.25), [cfg.echoes[0]], taps))
                        gains.append(abs(a - cfg.echoes[0][0]) / 0.1)
                        delays.append(abs(at[2] - delay))
                    residuals.append(residual)
                    if eq.starts:
                        track = [b[2] for b in eq.blocks if eq.starts[0] <= b[0] <
                                 eq.starts[0] + 16 * params.block]
                        if track:
                            swings.append(max(abs(t - delay) for t in track))
            row[str(esn0)] = {"residual": residuals, "gain": gains, "delay": delays,
                              "swing": swings, "timing": timing}
            print(f"  {name:18s} {esn0:3.0f} dB: residual median {np.median(residuals):6.1f} "
                  f"worst {max(residuals):6.1f} dB, {sum(r <= -20.0 for r in residuals)} of "
                  f"{len(residuals)} at -20 dB, gain {max(gains, default=float('nan')):.3f}, "
                  f"delay {max(delays, default=float('nan')):.3f}, first 16 blocks "
                  f"{max(swings, default=float('nan')):.3f} symbols, largest b/A "
                  f"{max(timing):.3g}")
        rows.append(row)
    out["steps"] = rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--quick", action="store_true", help="short form for CI")
    parser.add_argument("--sections", default=None)
    parser.add_argument("--out", type=Path, default=Path("build/eq/eq_study.json"))
    args = parser.parse_args()
    began = time.time()
    params = Params()
    out = {"quick": args.quick}
    if args.sections is None:
        args.sections = ("table,window,short,gains,search,detection,harm,echo,convergence"
                         if args.quick
                         else "table,window,short,gains,search,detection,harm,echo,convergence,"
                              "special,decay,settle,steps")
    actions = {"table": lambda: table_section(out, args.quick),
               "window": lambda: window_section(out, args.quick),
               "short": lambda: short_echo_section(out, args.quick),
               "gains": lambda: loop_gain_section(out, params),
               "search": lambda: search_section(out, args.quick),
               "detection": lambda: detection_section(out, args.quick),
               "harm": lambda: harm_section(out, args.quick, params),
               "echo": lambda: echo_section(out, args.quick, params),
               "convergence": lambda: convergence_section(out, args.quick, params),
               "special": lambda: special_section(out, args.quick, params),
               "decay": lambda: decay_section(out, args.quick, params),
               "settle": lambda: settle_section(out, args.quick, params),
               "steps": lambda: step_section(out, args.quick)}
    for name in args.sections.split(","):
        if name not in actions:
            sys.exit(f"unknown section {name}")
        actions[name]()
        sys.stdout.flush()
    missed = [name for name, passed, _ in CHECKS if not passed]
    out["checks"] = [{"check": n, "met": p, "detail": d} for n, p, d in CHECKS]
    args.out.parent.mkdir(parents=True, exist_ok=True)
    args.out.write_text(json.dumps(out, indent=1, default=lambda v: v.item()
                                   if hasattr(v, "item") else str(v)))
    print(f"\n{len(CHECKS) - len(missed)} of {len(CHECKS)} checks met, {time.time() - began:.0f} s")
    for name in missed:
        print(f"  missed: {name}")
    if missed or not CHECKS:
        sys.exit(1)


if __name__ == "__main__":
    main()
