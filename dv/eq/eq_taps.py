"""Minimum-error taps of the per-channel equalizer for one echo, in double precision."""

import numpy as np
from scipy.optimize import brentq

BIN_RATE = 1.0e9 / 3.0 / 16.0
MF_TAPS = 33
MF_CENTER = 16
TX_SPAN = 8
FIRST_TAP = 2
TAPS = 24
WINDOW = 48


def rrc(u, roll_off):
    u = np.atleast_1d(np.asarray(u, dtype=float))
    a = roll_off
    out = np.empty_like(u)
    zero = np.abs(u) < 1.0e-9
    edge = np.abs(np.abs(u) - 1.0 / (4.0 * a)) < 1.0e-9
    rest = ~(zero | edge)
    out[zero] = 1.0 - a + 4.0 * a / np.pi
    out[edge] = a / np.sqrt(2.0) * ((1.0 + 2.0 / np.pi) * np.sin(np.pi / (4.0 * a)) +
                                    (1.0 - 2.0 / np.pi) * np.cos(np.pi / (4.0 * a)))
    v = u[rest]
    out[rest] = (np.sin(np.pi * v * (1.0 - a)) + 4.0 * a * v * np.cos(np.pi * v * (1.0 + a))) / (
        np.pi * v * (1.0 - (4.0 * a * v) ** 2))
    return out


def raised_cosine(u, roll_off):
    u = np.atleast_1d(np.asarray(u, dtype=float))
    edge = np.abs(np.abs(u) - 1.0 / (2.0 * roll_off)) < 1.0e-9
    with np.errstate(divide="ignore", invalid="ignore"):
        out = np.sinc(u) * np.cos(np.pi * roll_off * u) / (1.0 - (2.0 * roll_off * u) ** 2)
    out[edge] = np.pi / 4.0 * np.sinc(1.0 / (2.0 * roll_off))
    return out


def matched_filter(samples_per_symbol, roll_off):
    taps = rrc((np.arange(MF_TAPS) - MF_CENTER) / samples_per_symbol, roll_off)
    return taps / np.sum(np.abs(taps)) * 2.0


class Pulse:
    """Composite pulse at the interpolator, unit at its centre, in symbol units.

    kind "receiver" is the transmit RRC (span of eight symbols) through the 33-tap matched
    filter of the symbol rate; kind "ideal" is the raised cosine of the roll-off.
    """

    def __init__(self, symbol_rate, roll_off, kind="receiver"):
        self.roll_off = roll_off
        self.kind = kind
        self.samples_per_symbol = BIN_RATE / symbol_rate
        self.taps = matched_filter(self.samples_per_symbol, roll_off)
        self.offsets = (np.arange(MF_TAPS) - MF_CENTER) / self.samples_per_symbol
        self.scale = 1.0
        self.scale = 1.0 / self(0.0)[0]

    def __call__(self, t):
        t = np.atleast_1d(np.asarray(t, dtype=float))
        if self.kind == "ideal":
            return raised_cosine(t, self.roll_off)
        u = t[:, None] - self.offsets[None, :]
        values = rrc(u.ravel(), self.roll_off).reshape(u.shape)
        values[np.abs(u) > TX_SPAN] = 0.0
        return values @ self.taps * self.scale


def pulse_constants(pulse, look_ahead):
    """q_m for m = -(L-1) .. L: the pulse at the mid point's offset 0.5 - m."""
    m = np.arange(-(look_ahead - 1), look_ahead + 1)
    return m, pulse(0.5 - m)


def on_time_constants(pulse, look_ahead):
    """p_m for m = -(L-1) .. L-1 without m = 0: the pulse at integer offsets."""
    m = np.arange(-(look_ahead - 1), look_ahead)
    m = m[m != 0]
    return m, pulse(-m.astype(float))


class Structure:
    """Decision-directed canceller: regressors and reference as linear maps of decisions.

    Every quantity at half-symbol point k (k = 2n on time, 2n + 1 mid) is a coefficient row
    over decisions d_j, j = -WINDOW .. WINDOW, relative to symbol n of the output.
    """

    def __init__(self, look_ahead, mid_constants, on_time_constants=None, first_tap=FIRST_TAP,
                 taps=TAPS):
        self.look_ahead = look_ahead
        self.mid = mid_constants
        self.on_time = on_time_constants
        self.first_tap = first_tap
        self.taps = taps
        self.delays = np.arange(first_tap, first_tap + taps)

    def regressor(self, k):
        row = np.zeros(2 * WINDOW + 1)
        n, phase = divmod(k, 2)
        if phase == 0:
            row[WINDOW + n] = 1.0
        else:
            m, q = self.mid
            row[WINDOW + n + m] += q
        return row

    def reference(self, k):
        row = self.regressor(k)
        n, phase = divmod(k, 2)
        if phase == 0 and self.on_time is not None:
            m, p = self.on_time
            row[WINDOW + n + m] += p
        return row

    def regressors(self, phase):
        return np.array([self.regressor(phase - i) for i in self.delays])


def received(pulse, phase, timing=0.0, echo=0.0, delay=0.0, echo_phase=0.0):
    """Interpolant at the output's point (phase 0 on time, 1 mid), sampled timing symbols late."""
    j = np.arange(-WINDOW, WINDOW + 1)
    t = 0.5 * phase + timing - j
    row = pulse(t).astype(complex)
    if echo != 0.0:
        row += echo * np.exp(1j * echo_phase) * pulse(t - delay)
    return row


def solve(structure, pulse, timing=0.0, echo=0.0, delay=0.0, echo_phase=0.0, iterations=6):
    """Minimum mean-square-error taps and tracked amplitude, both phases weighted equally."""
    rows = [structure.regressors(phase) for phase in (0, 1)]
    signals = [received(pulse, phase, timing, echo, delay, echo_phase) for phase in (0, 1)]
    references = [structure.reference(phase) for phase in (0, 1)]
    correlation = sum(r @ r.T for r in rows) / 2.0
    amplitude = 1.0
    taps = np.zeros(structure.taps, dtype=complex)
    for _ in range(iterations):
        cross = sum(r @ (x - amplitude * ref) for r, x, ref in zip(rows, signals, references)) / 2.0
        taps = np.linalg.solve(correlation, cross)
        on_time = signals[0] - taps @ rows[0]
        amplitude = on_time[WINDOW].real
    return taps, amplitude


def output_rows(structure, pulse, taps, timing, echo=0.0, delay=0.0, echo_phase=0.0):
    """Equalized output rows at the on-time point, the mid point after it and the next on time."""
    result = []
    for k in (0, 1, 2):
        n, phase = divmod(k, 2)
        x = np.roll(received(pulse, phase, timing, echo, delay, echo_phase), n)
        regs = np.array([structure.regressor(k - i) for i in structure.delays])
        result.append(x - (taps @ regs if taps is not None else 0.0))
    return result


def gardner_mean(structure, pulse, taps, timing, **channel):
    first, mid, second = output_rows(structure, pulse, taps, timing, **channel)
    return np.real(np.sum((first - second) * np.conj(mid)))


def gardner_null(structure, pulse, taps, span=0.2, **channel):
    """Timing (symbols, positive late) where the mean Gardner output crosses zero."""
    f = lambda t: gardner_mean(structure, pulse, taps, t, **channel)
    return brentq(f, -span, span, xtol=1.0e-9)


def equilibrium(structure, pulse, adapt=True, rounds=8, **channel):
    """Joint rest point of the timing loop and the adapted taps."""
    timing = 0.0
    taps = None
    amplitude = 1.0
    for _ in range(rounds):
        if adapt:
            taps, amplitude = solve(structure, pulse, timing, **channel)
        timing = gardner_null(structure, pulse, taps, **channel)
    return timing, taps, amplitude


def minimum_error_taps(symbol_rate, roll_off, echo, delay_symbols, echo_phase, look_ahead=3,
                       kind="receiver", full_reference=True):
    """Taps c_2 .. c_25 that the equalizer settles to for one echo, at the loop's rest point."""
    pulse = Pulse(symbol_rate, roll_off, kind)
    structure = Structure(look_ahead, pulse_constants(pulse, look_ahead),
                          on_time_constants(pulse, look_ahead) if full_reference else None)
    timing, taps, amplitude = equilibrium(structure, pulse, echo=echo, delay=delay_symbols,
                                          echo_phase=echo_phase)
    return taps
