"""Composite pulse, pulse table and analytic rest points of the one-echo equalizer."""

import functools
import math
from pathlib import Path

import numpy as np

SAMPLE_RATE = 1.0e9 / 3.0
DECIMATION = 16
BIN_RATE = SAMPLE_RATE / DECIMATION
MF_TAPS = 33
MF_CENTER = 16
TRANSMIT_SPAN = 8.0
PROTOTYPE = Path(__file__).resolve().parents[1] / "chz" / "cases" / "prototype.hex"

TABLE_POINTS = 256
TABLE_STEPS = 16
VALUE_FRACTION = 18
VALUE_BITS = 20
SLOPE_FRACTION = 16
SLOPE_BITS = 19

LOOK_AHEAD = 3
LAG_MIN = -3
LAG_MAX = 15
WINDOW = 3.0

GRID_STEP = 1.0 / 512.0
GRID_SPAN = 24.0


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
    """Transmit pulse, bin response and recommended matched filter, 1.0 at the centre.

    With matched False the pulse stops at the bin output, which is what the channel
    simulation's samples carry before their matched filter, and is left unscaled.
    """

    def __init__(self, symbol_rate, roll_off, bin_response=True, span=TRANSMIT_SPAN,
                 matched=True):
        self.symbol_rate = symbol_rate
        self.roll_off = roll_off
        self.span = span
        samples_per_symbol = BIN_RATE / symbol_rate
        taps = mf_taps(symbol_rate, roll_off) if matched else np.ones(1)
        centre = (len(taps) - 1) / 2.0
        if bin_response:
            bank = prototype()
            chain = np.zeros(DECIMATION * (len(taps) - 1) + len(bank))
            for k, tap in enumerate(taps):
                chain[DECIMATION * k:DECIMATION * k + len(bank)] += tap * bank
            self.weights = chain
            self.offsets = (np.arange(len(chain)) - (len(chain) - 1) / 2.0) / (
                DECIMATION * samples_per_symbol)
        else:
            self.weights = taps
            self.offsets = (np.arange(len(taps)) - centre) / samples_per_symbol
        self.scale = 1.0
        if matched:
            self.scale = 1.0 / self(0.0)[0]

    def _sum(self, t, shape):
        t = np.atleast_1d(np.asarray(t, dtype=float))
        flat = t.ravel()
        result = np.empty(flat.shape)
        rows = max(1, 262144 // len(self.weights))
        for first in range(0, len(flat), rows):
            u = flat[first:first + rows, None] - self.offsets[None, :]
            result[first:first + rows] = shape(u.ravel(), self.roll_off, self.span).reshape(
                u.shape) @ self.weights
        return result.reshape(t.shape) * self.scale

    def __call__(self, t):
        return self._sum(t, transmit_pulse)

    def slope(self, t):
        """Slope per symbol, without the steps where the transmit pulse is cut off."""
        return self._sum(t, transmit_slope)


class GridPulse:
    """An even pulse held on a fine grid and read by cubic interpolation."""

    def __init__(self, pulse, step=GRID_STEP, span=GRID_SPAN):
        self.step = step
        self.span = span
        half = np.arange(int(round(span / step)) + 3) * step
        values = pulse(half)
        slopes = pulse.slope(half)
        self.values = np.concatenate([values[:0:-1], values])
        self.slopes = np.concatenate([-slopes[:0:-1], slopes])
        self.origin = len(values) - 1

    def _read(self, table, t):
        t = np.asarray(t, dtype=float)
        position = t / self.step + self.origin
        inside = (t > -self.span) & (t < self.span)
        position = np.where(inside, position, self.origin)
        base = np.floor(position).astype(np.int64)
        mu = position - base
        w0 = -mu * (mu - 1.0) * (mu - 2.0) / 6.0
        w1 = (mu + 1.0) * (mu - 1.0) * (mu - 2.0) / 2.0
        w2 = -(mu + 1.0) * mu * (mu - 2.0) / 2.0
        w3 = (mu + 1.0) * mu * (mu - 1.0) / 6.0
        value = (w0 * table[base - 1] + w1 * table[base] + w2 * table[base + 1] +
                 w3 * table[base + 2])
        return np.where(inside, value, 0.0)

    def __call__(self, t):
        return self._read(self.values, t)

    def slope(self, t):
        return self._read(self.slopes, t)


@functools.lru_cache(maxsize=None)
def composite(symbol_rate, roll_off, bin_response=True):
    return GridPulse(CompositePulse(symbol_rate, roll_off, bin_response))


@functools.lru_cache(maxsize=None)
def bin_pulse(symbol_rate, roll_off, bin_response=True):
    """Transmit pulse through the bin response, as the channel's bin samples carry it."""
    return GridPulse(CompositePulse(symbol_rate, roll_off, bin_response, matched=False),
                     step=1.0 / 1024.0, span=14.0)


def to_word(values, fraction, bits):
    codes = np.floor(np.asarray(values) * 2.0 ** fraction + 0.5).astype(np.int64)
    return np.clip(codes, -(1 << (bits - 1)), (1 << (bits - 1)) - 1)


@functools.lru_cache(maxsize=None)
def _table(symbol_rate, roll_off, bin_response):
    pulse = CompositePulse(symbol_rate, roll_off, bin_response)
    points = np.arange(TABLE_POINTS) / TABLE_STEPS
    return pulse(points), pulse.slope(points)


def pulse_table(symbol_rate, roll_off, bin_response=True):
    """Recommended pulse table: g_i and s_i at t_i = i/16 symbols, as floats and words.

    The words are g_i as signed 20 bits with 18 fraction bits and s_i as signed 19 bits
    with 16 fraction bits per symbol, the formats of the pulse table window.
    """
    values, slopes = _table(float(symbol_rate), float(roll_off), bool(bin_response))
    return (values.copy(), slopes.copy(), to_word(values, VALUE_FRACTION, VALUE_BITS),
            to_word(slopes, SLOPE_FRACTION, SLOPE_BITS))


def word_table(symbol_rate, roll_off, bin_response=True):
    """The table as the equalizer holds it, the words back in units of one."""
    _, _, value_words, slope_words = pulse_table(symbol_rate, roll_off, bin_response)
    return value_words / 2.0 ** VALUE_FRACTION, slope_words / 2.0 ** SLOPE_FRACTION


def table_read(values, slopes, t, steps=TABLE_STEPS):
    """g(t) and g'(t) by the table rule: nearest point, ties away from zero, slope term."""
    t = np.asarray(t, dtype=float)
    magnitude = np.abs(t)
    index = np.floor(magnitude * steps + 0.5).astype(np.int64)
    inside = index < len(values)
    safe = np.where(inside, index, 0)
    value = np.where(inside, values[safe] + (magnitude - safe / steps) * slopes[safe], 0.0)
    slope = np.where(inside, np.where(t < 0.0, -slopes[safe], slopes[safe]), 0.0)
    return value, slope


def print_table(symbol_rate, roll_off, bin_response=True):
    values, slopes, value_words, slope_words = pulse_table(symbol_rate, roll_off, bin_response)
    print(f"# pulse table, {symbol_rate / 1e6:g} MBd, roll-off {roll_off:g}")
    print("#   i   t_i       g_i          s_i          word 2i  word 2i+1")
    for i in range(TABLE_POINTS):
        print(f"{i:5d} {i / TABLE_STEPS:7.4f}  {values[i]:+.8f}  {slopes[i]:+.8f}  "
              f"0x{int(value_words[i]) & 0xFFFFF:05X}  0x{int(slope_words[i]) & 0x7FFFF:05X}")


# rows over the decisions d_(n-m) for the analytic rest points

ROW_FIRST = -24
ROW_LAST = 48


def lag_grid(lag_min=LAG_MIN, lag_max=LAG_MAX):
    """Phase and lag of every tap, phase-major, and the argument j + p/2."""
    lags = np.arange(lag_min, lag_max + 1)
    phase = np.repeat([0, 1], len(lags))
    lag = np.tile(lags, 2)
    return phase, lag, lag + phase / 2.0


def echo_taps(table, gain, delay, window=WINDOW, lag_min=LAG_MIN, lag_max=LAG_MAX):
    """Taps h(p, j) of an estimate, read from a table (values, slopes) by the table rule."""
    phase, lag, where = lag_grid(lag_min, lag_max)
    t = where - delay
    value, _ = table_read(table[0], table[1], t)
    return np.where(t <= window, gain * value, 0.0).reshape(2, -1), lag_min


def channel_row(pulse, phase, timing, echoes=()):
    """Coefficients of d_(n-m), m = ROW_FIRST .. ROW_LAST, at output phase p, sampled late."""
    m = np.arange(ROW_FIRST, ROW_LAST + 1)
    t = m + phase / 2.0 + timing
    row = pulse(t).astype(complex)
    for gain, delay in echoes:
        row = row + gain * pulse(t - delay)
    return row


def output_rows(pulse, timing, echoes=(), taps=None):
    rows = []
    for phase in (0, 1):
        row = channel_row(pulse, phase, timing, echoes)
        if taps is not None:
            values, lag_min = taps
            first = lag_min - ROW_FIRST
            row[first:first + values.shape[1]] -= values[phase]
        rows.append(row)
    return rows


def gardner_mean(pulse, timing, echoes=(), taps=None):
    """Mean Gardner output with symbol n on time, the mid point and symbol n + 1."""
    on, mid = output_rows(pulse, timing, echoes, taps)
    following = np.concatenate([on[1:], [0.0]])
    return float(np.real(np.sum((on - following) * np.conj(mid))))


def gardner_null(pulse, echoes=(), taps=None, span=0.3, tolerance=1.0e-9):
    """Timing (symbols, late positive) at which the mean Gardner output is zero."""
    low, high = -span, span
    f_low = gardner_mean(pulse, low, echoes, taps)
    f_high = gardner_mean(pulse, high, echoes, taps)
    if f_low * f_high > 0.0:
        raise ValueError("no sign change in the search span")
    while high - low > tolerance:
        middle = 0.5 * (low + high)
        f_middle = gardner_mean(pulse, middle, echoes, taps)
        if f_middle * f_low > 0.0:
            low, f_low = middle, f_middle
        else:
            high = middle
    return 0.5 * (low + high)


def residual_power(pulse, echoes, taps, timing=0.0):
    """Power of the echo left on the equalized path over the echo's own, both phases."""
    left = 0.0
    echo = 0.0
    direct = output_rows(pulse, timing)
    for phase, row in enumerate(output_rows(pulse, timing, echoes, taps)):
        left += np.sum(np.abs(row - direct[phase]) ** 2)
    for phase, row in enumerate(output_rows(pulse, timing, echoes)):
        echo += np.sum(np.abs(row - direct[phase]) ** 2)
    return left / echo


def main():
    import argparse
    parser = argparse.ArgumentParser(description="pulse table and matched-filter words")
    parser.add_argument("--rate", type=float, default=2.5e6)
    parser.add_argument("--roll-off", type=float, default=0.25)
    parser.add_argument("--table", action="store_true", help="print the pulse table")
    parser.add_argument("--mf", action="store_true", help="print the matched-filter words")
    parser.add_argument("--no-bin-response", action="store_true",
                        help="leave the channelizer's bin response out of the pulse")
    args = parser.parse_args()
    if args.mf:
        for k, word in enumerate(mf_words(args.rate, args.roll_off)):
            print(f"{k:2d} {word:+7d} 0x{word & 0x3FFFF:05X}")
    if args.table or not args.mf:
        print_table(args.rate, args.roll_off, not args.no_bin_response)


if __name__ == "__main__":
    main()
