"""Minimum-error taps of the per-channel equalizer for a channel with one echo.

Every quantity at half-symbol point k (k = 2n on time, 2n + 1 mid) is a row of coefficients
over the decisions d_j, j = -WINDOW .. WINDOW, relative to symbol n of the output. The
expectations over independent equiprobable decisions are then inner products of rows, and
the taps that the update settles to solve the normal equations of those rows.
"""

import functools
import math
from pathlib import Path

import numpy as np

BIN_RATE = 1.0e9 / 3.0 / 16.0
MF_TAPS = 33
MF_CENTER = 16
FIRST_TAP = 2
TAPS = 24
LOOK_AHEAD = 3
LOOKBACK = 16
WINDOW = 64
STEP = 1.0e-4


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


SAMPLE_RATE = 1.0e9 / 3.0
DECIMATION = 16
TRANSMIT_SPAN = 8.0
TABLE_POINTS = 256
TABLE_STEPS = 16
VALUE_FRACTION = 18
VALUE_BITS = 20
SLOPE_FRACTION = 16
SLOPE_BITS = 19
PROTOTYPE = Path(__file__).resolve().parents[1] / "chz" / "cases" / "prototype.hex"


def transmit_pulse(u, roll_off, span=TRANSMIT_SPAN):
    u = np.atleast_1d(np.asarray(u, dtype=float))
    return np.where(np.abs(u) <= span, rrc(u, roll_off), 0.0)


def transmit_slope(u, roll_off, span=TRANSMIT_SPAN):
    u = np.atleast_1d(np.asarray(u, dtype=float))
    step = 1.0e-5
    return np.where(np.abs(u) <= span,
                    (rrc(u + step, roll_off) - rrc(u - step, roll_off)) / (2.0 * step), 0.0)


def mf_words(symbol_rate, roll_off):
    """Words w(0) .. w(16) of the recommended matched filter, 65536 a gain of one."""
    samples_per_symbol = BIN_RATE / symbol_rate
    taps = rrc((np.arange(MF_TAPS) - MF_CENTER) / samples_per_symbol, roll_off)
    scaled = taps[:MF_CENTER + 1] / np.sum(np.abs(taps)) * 131071.0
    return [int(math.trunc(v + (0.5 if v >= 0.0 else -0.5))) for v in scaled]


def mf_taps(symbol_rate, roll_off):
    words = mf_words(symbol_rate, roll_off)
    return np.array(words + words[-2::-1], dtype=float) / 65536.0


@functools.lru_cache(maxsize=None)
def prototype():
    values = []
    for line in PROTOTYPE.read_text().splitlines():
        line = line.split("//")[0].strip()
        if line:
            raw = int(line, 16)
            values.append(raw - (1 << 18) if raw & (1 << 17) else raw)
    values = np.array(values, dtype=float)
    return values / values.sum()


class CompositePulse:
    """Transmit pulse, bin response and recommended matched filter, 1.0 at the centre."""

    def __init__(self, symbol_rate, roll_off, bin_response=True, span=TRANSMIT_SPAN):
        self.symbol_rate = symbol_rate
        self.roll_off = roll_off
        self.span = span
        samples_per_symbol = BIN_RATE / symbol_rate
        taps = mf_taps(symbol_rate, roll_off)
        if bin_response:
            bank = prototype()
            chain = np.zeros(DECIMATION * (MF_TAPS - 1) + len(bank))
            for k, tap in enumerate(taps):
                chain[DECIMATION * k:DECIMATION * k + len(bank)] += tap * bank
            self.weights = chain
            self.offsets = (np.arange(len(chain)) - (len(chain) - 1) / 2.0) / (
                DECIMATION * samples_per_symbol)
        else:
            self.weights = taps
            self.offsets = (np.arange(MF_TAPS) - MF_CENTER) / samples_per_symbol
        self.scale = 1.0
        self.scale = 1.0 / self(0.0)[0]

    def _sum(self, t, shape):
        t = np.atleast_1d(np.asarray(t, dtype=float))
        flat = t.ravel()
        result = np.empty(flat.shape)
        for first in range(0, len(flat), 256):
            u = flat[first:first + 256, None] - self.offsets[None, :]
            result[first:first + 256] = shape(u.ravel(), self.roll_off, self.span).reshape(
                u.shape) @ self.weights
        return result.reshape(t.shape) * self.scale

    def __call__(self, t):
        return self._sum(t, transmit_pulse)

    def slope(self, t):
        """Slope per symbol, without the steps where the transmit pulse is cut off."""
        return self._sum(t, transmit_slope)


def to_word(values, fraction, bits):
    codes = np.floor(np.asarray(values) * 2.0 ** fraction + 0.5).astype(np.int64)
    return np.clip(codes, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


@functools.lru_cache(maxsize=None)
def _table(symbol_rate, roll_off, bin_response):
    pulse = CompositePulse(symbol_rate, roll_off, bin_response)
    points = np.arange(TABLE_POINTS) / TABLE_STEPS
    values = pulse(points)
    slopes = pulse.slope(points)
    return values, slopes


def pulse_table(symbol_rate, roll_off, bin_response=True):
    """Recommended pulse table: g_i and s_i at t_i = i/16 symbols, as floats and words.

    The words are g_i as signed 20 bits with 18 fraction bits and s_i as signed 19 bits
    with 16 fraction bits per symbol, the formats of the pulse table window.
    """
    values, slopes = _table(float(symbol_rate), float(roll_off), bool(bin_response))
    return (values.copy(), slopes.copy(), to_word(values, VALUE_FRACTION, VALUE_BITS),
            to_word(slopes, SLOPE_FRACTION, SLOPE_BITS))


def table_read(values, slopes, t):
    """g(t) and g'(t) by the table rule: nearest point, ties away from zero, slope term."""
    t = np.asarray(t, dtype=float)
    magnitude = np.abs(t)
    index = np.floor(magnitude * TABLE_STEPS + 0.5).astype(np.int64)
    inside = index < len(values)
    safe = np.where(inside, index, 0)
    value = np.where(inside, values[safe] + (magnitude - safe / TABLE_STEPS) * slopes[safe], 0.0)
    slope = np.where(inside, np.where(t < 0.0, -slopes[safe], slopes[safe]), 0.0)
    return value, slope


def print_table(symbol_rate, roll_off, bin_response=True):
    values, slopes, value_words, slope_words = pulse_table(symbol_rate, roll_off, bin_response)
    print(f"# pulse table, {symbol_rate / 1e6:g} MBd, roll-off {roll_off:g}")
    print("#   i   t_i       g_i          s_i          word 2i  word 2i+1")
    for i in range(TABLE_POINTS):
        print(f"{i:5d} {i / TABLE_STEPS:7.4f}  {values[i]:+.8f}  {slopes[i]:+.8f}  "
              f"0x{int(value_words[i]) & 0xFFFFF:05X}  0x{int(slope_words[i]) & 0x7FFFF:05X}")


def matched_filter(samples_per_symbol, roll_off):
    taps = rrc((np.arange(MF_TAPS) - MF_CENTER) / samples_per_symbol, roll_off)
    return taps / np.sum(np.abs(taps)) * 2.0


class Pulse:
    """Composite pulse at the interpolator in symbol units, 1.0 at its centre.

    Kind "receiver" is the untruncated transmit RRC through the 33-tap matched filter of
    the symbol rate, as the recommended settings build it. Kind "ideal" is the raised cosine.
    """

    def __init__(self, symbol_rate, roll_off, kind="receiver"):
        self.roll_off = roll_off
        self.kind = kind
        self.symbol_rate = symbol_rate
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
        return values @ self.taps * self.scale

    def slope(self, t):
        return (self(np.asarray(t) + STEP) - self(np.asarray(t) - STEP)) / (2.0 * STEP)


def pulse_constants(pulse, look_ahead=LOOK_AHEAD):
    """Mid-point constants q_m, m = -(L-1) .. L, the pulse at offset 0.5 - m."""
    m = np.arange(-(look_ahead - 1), look_ahead + 1)
    return m, pulse(0.5 - m)


def reference_constants(pulse, look_ahead=LOOK_AHEAD, lookback=LOOKBACK):
    """Reference and slope constants over m = -P .. L at the on-time and mid offsets."""
    m = np.arange(-lookback, look_ahead + 1)
    return {"m": m,
            "on": pulse(-m.astype(float)), "mid": pulse(0.5 - m),
            "on_slope": pulse.slope(-m.astype(float)), "mid_slope": pulse.slope(0.5 - m)}


class Structure:
    """The canceller's regressors, reference and timing term as rows over the decisions.

    lookback None gives the reference A s_k (d_n on time, the 2L mid constants) with no
    timing term, and interference adds p_1 .. p_3 on time as the specification's reference. Otherwise the reference spans m = -lookback .. L at both phases,
    and a tracked timing term b u_k (u_k the slope of the pulse rebuilt from the decisions)
    enters the error when timing_term is set.
    """

    def __init__(self, pulse, look_ahead=LOOK_AHEAD, lookback=LOOKBACK, timing_term=True,
                 first_tap=FIRST_TAP, taps=TAPS, interference=False):
        self.look_ahead = look_ahead
        self.lookback = lookback
        self.interference = None
        if interference:
            self.interference = pulse(np.array([1.0, 2.0, 3.0]))
        self.first_tap = first_tap
        self.taps = taps
        self.delays = np.arange(first_tap, first_tap + taps)
        self.mid_m, self.mid_q = pulse_constants(pulse, look_ahead)
        self.timing_term = timing_term and lookback is not None
        if lookback is not None:
            self.constants = reference_constants(pulse, look_ahead, lookback)

    def regressor(self, k):
        row = np.zeros(2 * WINDOW + 1)
        n, phase = divmod(k, 2)
        if phase == 0:
            row[WINDOW + n] = 1.0
        else:
            row[WINDOW + n + self.mid_m] += self.mid_q
        return row

    def _rebuilt(self, k, name):
        row = np.zeros(2 * WINDOW + 1)
        n, phase = divmod(k, 2)
        row[WINDOW + n + self.constants["m"]] = self.constants[
            ("on" if phase == 0 else "mid") + name]
        return row

    def reference(self, k):
        if self.lookback is None:
            row = self.regressor(k)
            n, phase = divmod(k, 2)
            if self.interference is not None and phase == 0:
                p1, p2, p3 = self.interference
                for m, value in ((-1, p1), (1, p1), (-2, p2), (2, p2), (3, p3)):
                    row[WINDOW + n + m] += value
            return row
        return self._rebuilt(k, "")

    def slope(self, k):
        return self._rebuilt(k, "_slope")

    def regressors(self, k):
        return np.array([self.regressor(k - i) for i in self.delays])


def received(pulse, k, timing=0.0, echo=0.0, delay=0.0, echo_phase=0.0):
    """Interpolant k sampled timing symbols late, the echo delay symbols after the direct."""
    n, phase = divmod(k, 2)
    j = np.arange(-WINDOW, WINDOW + 1)
    t = n + 0.5 * phase + timing - j
    row = pulse(t).astype(complex)
    if echo != 0.0:
        row += echo * np.exp(1j * echo_phase) * pulse(t - delay)
    return row


def solve(structure, pulse, timing=0.0, iterations=40, **channel):
    """Taps, amplitude and timing term at which the update's mean is zero.

    The amplitude follows the mean of Re(y) d at on-time outputs, as the block tracks it.
    """
    phases = (0, 1)
    rows = [structure.regressors(k) for k in phases]
    if structure.timing_term:
        rows = [np.vstack([r, structure.slope(k)]) for r, k in zip(rows, phases)]
    signals = [received(pulse, k, timing, **channel) for k in phases]
    references = [structure.reference(k) for k in phases]
    correlation = sum(r @ r.T for r in rows) / 2.0
    amplitude = 1.0
    solution = np.zeros(len(rows[0]), dtype=complex)
    for _ in range(iterations):
        cross = sum(r @ (x - amplitude * ref) for r, x, ref in zip(rows, signals, references))
        solution = np.linalg.solve(correlation, cross / 2.0)
        taps = solution[:structure.taps]
        on_time = signals[0] - taps @ rows[0][:structure.taps]
        updated = on_time[WINDOW].real
        if abs(updated - amplitude) < 1.0e-13:
            break
        amplitude = updated
    timing_term = solution[structure.taps] if structure.timing_term else 0.0
    return solution[:structure.taps], amplitude, timing_term


def output_rows(structure, pulse, taps, timing, **channel):
    """Equalized outputs at an on-time point, the mid point after it and the next on time."""
    result = []
    for k in (0, 1, 2):
        x = received(pulse, k, timing, **channel)
        if taps is not None:
            x = x - taps @ structure.regressors(k)
        result.append(x)
    return result


def gardner_mean(structure, pulse, taps, timing, **channel):
    first, mid, second = output_rows(structure, pulse, taps, timing, **channel)
    return float(np.real(np.sum((first - second) * np.conj(mid))))


def bisect(f, low, high, tolerance=1.0e-10):
    f_low = f(low)
    if f_low * f(high) > 0.0:
        raise ValueError("no sign change in the search span")
    while high - low > tolerance:
        middle = 0.5 * (low + high)
        f_middle = f(middle)
        if f_middle * f_low > 0.0:
            low, f_low = middle, f_middle
        else:
            high = middle
    return 0.5 * (low + high)


def gardner_null(structure, pulse, taps, span=0.3, **channel):
    """Timing (symbols, late positive) where the mean Gardner output is zero, taps held."""
    return bisect(lambda t: gardner_mean(structure, pulse, taps, t, **channel), -span, span)


def loop_through(structure, pulse, timing=0.0, change=0.002, **channel):
    """Slope of the null against the timing at which the taps adapted; above 1 drifts."""
    low = gardner_null(structure, pulse, solve(structure, pulse, timing, **channel)[0], **channel)
    high = gardner_null(structure, pulse,
                        solve(structure, pulse, timing + change, **channel)[0], **channel)
    return (high - low) / change


def rest_point(structure, pulse, span=0.1, **channel):
    """Timing where the loop's null and the adapted taps agree, with the taps there."""
    f = lambda t: gardner_null(structure, pulse, solve(structure, pulse, t, **channel)[0],
                               **channel) - t
    timing = bisect(f, -span, span, 1.0e-8)
    taps, amplitude, timing_term = solve(structure, pulse, timing, **channel)
    return timing, taps, amplitude, timing_term


def residual_echo(structure, pulse, taps, timing=0.0, **channel):
    """Power of the echo left on the equalized path over the echo's own, both phases."""
    left = 0.0
    echo = 0.0
    for k in (0, 1):
        direct = received(pulse, k, timing)
        total = received(pulse, k, timing, **channel)
        regs = structure.regressors(k)
        left += np.sum(np.abs(total - direct - taps @ regs) ** 2)
        echo += np.sum(np.abs(total - direct) ** 2)
    return left / echo


def minimum_error_taps(symbol_rate, roll_off, echo, delay_symbols, echo_phase,
                       look_ahead=LOOK_AHEAD, lookback=LOOKBACK):
    """Taps c_2 .. c_25 (unit direct wave) that the equalizer settles to for one echo."""
    pulse = Pulse(symbol_rate, roll_off)
    structure = Structure(pulse, look_ahead, lookback)
    timing, taps, _, _ = rest_point(structure, pulse, echo=echo, delay=delay_symbols,
                                    echo_phase=echo_phase)
    return taps


def main():
    import argparse
    parser = argparse.ArgumentParser(description="minimum-error taps or reference constants")
    parser.add_argument("--rate", type=float, default=2.5e6)
    parser.add_argument("--roll-off", type=float, default=0.25)
    parser.add_argument("--echo", type=float, default=0.1)
    parser.add_argument("--delay", type=float, default=2.5, help="echo delay in symbols")
    parser.add_argument("--phase", type=float, default=0.0, help="echo phase in degrees")
    parser.add_argument("--constants", action="store_true",
                        help="print the reference and slope constants instead")
    parser.add_argument("--table", action="store_true", help="print the pulse table instead")
    parser.add_argument("--no-bin-response", action="store_true",
                        help="leave the channelizer's bin response out of the pulse")
    args = parser.parse_args()
    if args.table:
        print_table(args.rate, args.roll_off, not args.no_bin_response)
        return
    if args.constants:
        table = reference_constants(Pulse(args.rate, args.roll_off))
        for m, on, mid, on_slope, mid_slope in zip(table["m"], table["on"], table["mid"],
                                                   table["on_slope"], table["mid_slope"]):
            print(f"{m:+3d} {on:+.6f} {mid:+.6f} {on_slope:+.6f} {mid_slope:+.6f}")
        return
    taps = minimum_error_taps(args.rate, args.roll_off, args.echo, args.delay,
                              np.radians(args.phase))
    for i, tap in zip(range(FIRST_TAP, FIRST_TAP + TAPS), taps):
        print(f"{i:2d} {tap.real:+.6f} {tap.imag:+.6f}")


if __name__ == "__main__":
    main()
