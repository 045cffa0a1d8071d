#!/usr/bin/env python3
"""Word-length sweep of the transmitter's multipliers and its waveform targets.

A bit-level NumPy model of the shaper, interpolator and output stage is run
against double precision. Each multiplication's word lengths are varied one at
a time around the chosen point and scored by maximum absolute and RMS error.
The chosen point is then run for both roll-offs at 1.25, 2.5 and 5 MBd and
measured against the targets of the transmitter specification. The script
prints reStructuredText tables and exits non-zero when a target is missed.
"""
import argparse
import math
import pathlib
import sys

import numpy as np

ROOT = pathlib.Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "rtl" / "tx"))
sys.path.insert(0, str(ROOT / "rtl" / "demod"))
sys.path.insert(0, str(ROOT / "dv" / "front"))
import gen_tx_interp  # noqa: E402
import sweep_front  # noqa: E402

CYCLE_NS = 3.0
CLOCK_HZ = 1e9 / CYCLE_NS
PHASES = 16
TERMS = 8
HALF_SPAN = 4
DENSITY = 128
TABLE_DEPTH = 512
RECIP_SHIFT = 39
DAC_SCALE = 1024
GAIN_ONE = 1 << 14
COS_FRAC = 17

CHOSEN = {
    "dist_frac": 16,
    "arg_frac": 24,
    "point_frac": 17,
    "slope_frac": 18,
    "frac_w": 12,
    "base_frac": 17,
    "coef_frac": gen_tx_interp.COEF_FRAC,
    "interp_frac": 17,
    "scaled_frac": 19,
    "level_frac": 8,
}
RATES_NS = (800.0, 400.0, 200.0)
ROLL_OFFS = (0.25, 0.35)


def rrc(u, alpha):
    u = np.abs(np.asarray(u, dtype=float))
    out = np.empty_like(u)
    center = u < 1e-12
    edge = np.abs(u - 1 / (4 * alpha)) < 1e-12
    rest = ~(center | edge)
    out[center] = 1 - alpha + 4 * alpha / math.pi
    out[edge] = alpha / math.sqrt(2) * (
        (1 + 2 / math.pi) * math.sin(math.pi / (4 * alpha))
        + (1 - 2 / math.pi) * math.cos(math.pi / (4 * alpha))
    )
    x = u[rest]
    out[rest] = (np.sin(math.pi * x * (1 - alpha)) + 4 * alpha * x * np.cos(math.pi * x * (1 + alpha))) / (
        math.pi * x * (1 - (4 * alpha * x) ** 2)
    )
    return out


def pulse(u, alpha):
    """Root-raised-cosine under a Hann taper of eight symbols."""
    u = np.asarray(u, dtype=float)
    taper = np.cos(math.pi * u / (2 * HALF_SPAN)) ** 2
    return np.where(np.abs(u) < HALF_SPAN, rrc(u, alpha) * taper, 0.0)


def table(alpha, point_frac=17, slope_frac=18):
    """Point and slope words as the specification builds them."""
    j = np.arange(-1, TABLE_DEPTH + 2)
    p = pulse(j / DENSITY, alpha)
    p[0] = p[2]
    q = p[1:-1] - (p[2:] - 2 * p[1:-1] + p[:-2]) / 12
    points = np.floor(q[:-1] * 2.0**point_frac + 0.5).astype(np.int64)
    slopes = np.floor(q[1:] * 2.0**slope_frac + 0.5).astype(np.int64) - (points << (slope_frac - point_frac))
    return points, slopes


def round_shift(value, shift):
    if shift <= 0:
        return value << (-shift)
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def scores(error):
    error = np.abs(np.asarray(error, dtype=float))
    return error.max(), math.sqrt(np.mean(error**2))


class Stream:
    """Random symbols on a uniform grid, sampled on the frame grid and every cycle."""

    def __init__(self, rng, period_ns, alpha, cycles):
        self.period = period_ns
        self.alpha = alpha
        self.recip = int(round(2.0**RECIP_SHIFT / period_ns))
        self.origin = rng.uniform(0, period_ns)
        count = int(cycles * CYCLE_NS / period_ns) + 4 * HALF_SPAN
        self.bits = rng.integers(0, 2, count)
        self.signs = 1.0 - 2.0 * self.bits
        self.cycle_time = np.arange(cycles) * CYCLE_NS + (HALF_SPAN + 1) * period_ns
        self.sample_time = self.cycle_time[::PHASES]

    def ideal(self, times):
        """Double-precision baseband at the given local times."""
        newest = np.floor((times - self.origin) / self.period).astype(np.int64) + HALF_SPAN
        total = np.zeros_like(times)
        for place in range(TERMS + 1):
            k = newest - place
            u = (times - self.origin - k * self.period) / self.period
            total += self.signs[k] * pulse(u, self.alpha)
        return total


def shaper(stream, widths, words=None, argument_only=False):
    """Bit-level shaper: argument product, table reads, slope products and the sum."""
    t = stream.sample_time
    newest = np.floor((t - stream.origin + HALF_SPAN * stream.period) / stream.period).astype(np.int64)
    center = stream.origin + newest * stream.period
    distance = np.floor((t - center) * 2.0 ** widths["dist_frac"]).astype(np.int64)
    shift = RECIP_SHIFT + widths["dist_frac"] - widths["arg_frac"]
    argument = (distance * stream.recip) >> shift
    if argument_only:
        exact = (t - center) / stream.period
        return argument / 2.0 ** widths["arg_frac"] - exact
    if words is None:
        words = table(stream.alpha, widths["point_frac"], widths["slope_frac"])
    points, slopes = words
    one = 1 << widths["arg_frac"]
    index_lsb = widths["arg_frac"] - 7
    total = np.zeros_like(argument)
    for place in range(TERMS):
        magnitude = np.abs(argument + place * one)
        used = magnitude < HALF_SPAN * one
        index = np.where(used, magnitude >> index_lsb, 0)
        frac = (magnitude >> (index_lsb - widths["frac_w"])) & ((1 << widths["frac_w"]) - 1)
        term = (points[index] << (widths["slope_frac"] - widths["point_frac"] + widths["frac_w"])) + slopes[index] * frac
        total += np.where(used, stream.signs[newest - place] * term, 0).astype(np.int64)
    base = round_shift(total, widths["slope_frac"] + widths["frac_w"] - widths["base_frac"])
    return saturate(base, widths["base_frac"] + 3)


_prototype = []


def prototype():
    """The interpolator's double-precision design, computed once."""
    if not _prototype:
        _prototype.append(gen_tx_interp.design())
    return _prototype[0]


def interpolate(base, widths, coefs=None):
    """Polyphase interpolator on integer taps, rounded to the output width."""
    if coefs is None:
        coefs = gen_tx_interp.quantize(prototype(), widths["coef_frac"])
    taps = coefs.reshape(-1)[:-1]
    upsampled = np.zeros(len(base) * PHASES, dtype=np.int64)
    upsampled[::PHASES] = base
    full = np.convolve(upsampled, taps.astype(np.int64))[: len(upsampled)]
    shift = widths["coef_frac"] + widths["base_frac"] - widths["interp_frac"]
    return saturate(round_shift(full, shift), widths["interp_frac"] + 3)


def mixer(interp, phase, gain, widths):
    """Gain product, cosine product and the level in DAC codes with fraction bits."""
    sin, cos, amplitude = sweep_front.sincos(phase, 8, 10, 18)
    product = interp * gain
    scaled = round_shift(product, widths["interp_frac"] + 14 - widths["scaled_frac"])
    scaled = scaled + (scaled >> COS_FRAC)
    scaled = saturate(scaled, widths["scaled_frac"] + 5)
    shift = widths["scaled_frac"] + COS_FRAC - 10 - widths["level_frac"]
    level = round_shift(scaled * cos, shift)
    return level / 2.0 ** widths["level_frac"]


def band_power(signal, low_hz, high_hz):
    """Power of a real record between two frequencies, both signs of frequency."""
    spectrum = np.fft.rfft(signal) / len(signal)
    freq = np.fft.rfftfreq(len(signal), 1 / CLOCK_HZ)
    inside = (freq >= low_hz) & (freq < high_hz)
    return 2 * np.sum(np.abs(spectrum[inside]) ** 2)


def waveform(stream, widths, tune, gain=GAIN_ONE):
    """Model output and ideal for one stream, aligned sample for sample."""
    base = shaper(stream, widths)
    interp = interpolate(base, widths)
    delay = (PHASES * gen_tx_interp.TAPS - 2) // 2
    phase = (np.arange(len(interp), dtype=np.int64) * tune) & 0xFFFFFFFF
    level = mixer(interp, phase, gain, widths)
    angle = 2 * math.pi * phase / 2.0**32
    times = stream.cycle_time[: len(interp)] - delay * CYCLE_NS
    ideal = gain / GAIN_ONE * DAC_SCALE * stream.ideal(times) * np.cos(angle)
    settle = PHASES * gen_tx_interp.TAPS * 2
    return level[settle:], ideal[settle:]


def targets(rng, widths, cycles, carriers):
    rows = []
    missed = False
    for alpha in ROLL_OFFS:
        for period in RATES_NS:
            for carrier_bin, offset_hz in carriers:
                stream = Stream(rng, period, alpha, cycles)
                carrier_hz = carrier_bin * CLOCK_HZ / 32 + offset_hz
                tune = int(round(carrier_hz / CLOCK_HZ * 2**32))
                level, ideal = waveform(stream, widths, tune)
                n = len(level) - len(level) % 2
                level, ideal = level[:n], ideal[:n]
                width = (1 + alpha) / (period * 1e-9)
                error = level - ideal
                inband = band_power(error, carrier_hz - width / 2, carrier_hz + width / 2)
                quant = (1 / 12) * width / (CLOCK_HZ / 2)
                added_db = 10 * math.log10(inband / quant)
                codes = np.clip(np.floor(level + 0.5), -8192, 8191)
                dac_error = codes - ideal
                bin_hz = CLOCK_HZ / 32
                own = band_power(ideal, carrier_bin * bin_hz - bin_hz / 2, carrier_bin * bin_hz + bin_hz / 2)
                worst = -math.inf
                for other in range(17):
                    if other == carrier_bin:
                        continue
                    power = band_power(dac_error, max(other * bin_hz - bin_hz / 2, 0), other * bin_hz + bin_hz / 2)
                    worst = max(worst, 10 * math.log10(power / own))
                missed |= added_db > -12 or worst > -60
                rows.append((alpha, 1e3 / period, carrier_hz / 1e6, added_db, worst))
    return rows, missed


def argument_rows(rng, cycles):
    rows = []
    for dist_frac, arg_frac in [(10, 24), (12, 24), (14, 24), (16, 24), (18, 24), (16, 18), (16, 20), (16, 22), (16, 26)]:
        widths = dict(CHOSEN, dist_frac=dist_frac, arg_frac=arg_frac)
        errors = np.concatenate(
            [shaper(Stream(rng, period, 0.25, cycles), widths, argument_only=True) for period in RATES_NS]
        )
        worst, rms = scores(errors * 2.0**20)
        rows.append((dist_frac, arg_frac, worst, rms))
    return rows


def shaper_rows(rng, cycles):
    """Baseband error against double precision, in units of 2^-17."""
    rows = []
    cases = [dict(frac_w=w) for w in (6, 8, 10, 12, 14)]
    cases += [dict(point_frac=p, slope_frac=p + 1) for p in (15, 16, 18)]
    cases += [dict(base_frac=b) for b in (13, 15, 19)]
    for change in cases:
        widths = dict(CHOSEN, **change)
        errors = []
        for alpha in ROLL_OFFS:
            for period in RATES_NS:
                stream = Stream(rng, period, alpha, cycles)
                base = shaper(stream, widths) / 2.0 ** widths["base_frac"]
                errors.append(base - stream.ideal(stream.sample_time))
        worst, rms = scores(np.concatenate(errors) * 2.0**17)
        rows.append((widths["point_frac"], widths["slope_frac"], widths["frac_w"], widths["base_frac"], worst, rms))
    return rows


def interp_rows(rng, cycles):
    """Interpolator output against the same taps in double precision, in units of 2^-17."""
    rows = []
    delay = (PHASES * gen_tx_interp.TAPS - 2) // 2
    for coef_frac, interp_frac in [(14, 17), (16, 17), (18, 17), (20, 17), (18, 13), (18, 15), (18, 19)]:
        widths = dict(CHOSEN, coef_frac=coef_frac, interp_frac=interp_frac)
        coefs = gen_tx_interp.quantize(prototype(), coef_frac)
        errors = []
        for period in RATES_NS:
            stream = Stream(rng, period, 0.35, cycles)
            base = shaper(stream, widths)
            fixed = interpolate(base, widths, coefs) / 2.0**interp_frac
            times = stream.cycle_time[: len(fixed)] - delay * CYCLE_NS
            settle = PHASES * gen_tx_interp.TAPS * 2
            errors.append((fixed - stream.ideal(times))[settle:])
        worst, rms = scores(np.concatenate(errors) * 2.0**17)
        rows.append((coef_frac, interp_frac, worst, rms))
    return rows


def mixer_rows(rng, cycles):
    """Level against the model's interpolated sample times gain times the exact cosine, in DAC codes."""
    rows = []
    for scaled_frac in (15, 17, 19, 21):
        widths = dict(CHOSEN, scaled_frac=scaled_frac)
        errors = []
        for period in RATES_NS:
            stream = Stream(rng, period, 0.25, cycles)
            interp = interpolate(shaper(stream, widths), widths)
            tune = int(round(3 * 2**27 + 0.013 * 2**32))
            phase = (np.arange(len(interp), dtype=np.int64) * tune) & 0xFFFFFFFF
            level = mixer(interp, phase, GAIN_ONE, widths)
            exact = interp / 2.0 ** widths["interp_frac"] * DAC_SCALE * np.cos(2 * math.pi * phase / 2.0**32)
            errors.append(level - exact)
        worst, rms = scores(np.concatenate(errors))
        rows.append((scaled_frac, worst, rms))
    return rows


def interp_response():
    coefs = gen_tx_interp.quantize(prototype())
    taps = coefs.reshape(-1)[:-1] / 2.0**gen_tx_interp.COEF_FRAC
    n = np.arange(len(taps)) - (len(taps) - 1) / 2
    freq = np.linspace(0, CLOCK_HZ / 2, 1 << 14)
    response = (np.cos(2 * np.pi * np.outer(freq / CLOCK_HZ, n)) @ taps) / PHASES
    passband = np.abs(response[freq <= gen_tx_interp.PASS_HZ] - 1).max()
    stop = 0.0
    for image in range(1, gen_tx_interp.IMAGES + 1):
        inside = np.abs(freq - image * CLOCK_HZ / PHASES) <= gen_tx_interp.PASS_HZ
        stop = max(stop, np.abs(response[inside]).max())
    return passband, 20 * math.log10(stop)


def taper_rows():
    """Energy of the pulse above 3.5 symbol rates, which the frame grid folds into the band at 5 MBd."""
    oversample = 256
    u = np.arange(-HALF_SPAN * oversample, HALF_SPAN * oversample + 1) / oversample
    rows = []
    for alpha in ROLL_OFFS:
        for name, shape in (("none", rrc(u, alpha)), ("Hann", pulse(u, alpha))):
            spectrum = np.abs(np.fft.rfft(shape, 1 << 18)) ** 2
            freq = np.fft.rfftfreq(1 << 18, 1 / oversample)
            share = spectrum[freq > 3.5].sum() / spectrum.sum()
            rows.append((alpha, name, 10 * math.log10(share)))
    return rows


def print_table(title, header, rows, formats):
    print(title)
    print("-" * len(title))
    print()
    print(".. list-table::")
    print("   :header-rows: 1")
    print()
    for index, name in enumerate(header):
        print(f"   {'*' if index == 0 else ' '} - {name}")
    for row in rows:
        for index, (value, form) in enumerate(zip(row, formats)):
            print(f"   {'*' if index == 0 else ' '} - {form.format(value)}")
    print()


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=1 << 17)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    sweep_cycles = args.cycles // 4

    print_table(
        "Argument product",
        ["Distance fraction bits", "Argument fraction bits", "Maximum error (2^-20 symbol)", "RMS error (2^-20 symbol)"],
        argument_rows(rng, sweep_cycles),
        ["{}", "{}", "{:.3f}", "{:.3f}"],
    )
    print_table(
        "Pulse table and slope products",
        ["Point fraction bits", "Slope fraction bits", "Interval fraction bits", "Baseband fraction bits",
         "Maximum error (2^-17)", "RMS error (2^-17)"],
        shaper_rows(rng, sweep_cycles),
        ["{}", "{}", "{}", "{}", "{:.2f}", "{:.2f}"],
    )
    print_table(
        "Interpolator products",
        ["Coefficient fraction bits", "Output fraction bits", "Maximum error (2^-17)", "RMS error (2^-17)"],
        interp_rows(rng, sweep_cycles),
        ["{}", "{}", "{:.2f}", "{:.2f}"],
    )
    print_table(
        "Output products",
        ["Scaled sample fraction bits", "Maximum error (codes)", "RMS error (codes)"],
        mixer_rows(rng, sweep_cycles),
        ["{}", "{:.4f}", "{:.4f}"],
    )
    print_table(
        "Pulse taper",
        ["Roll-off", "Taper", "Energy above 3.5 symbol rates (dB)"],
        taper_rows(),
        ["{}", "{}", "{:.1f}"],
    )
    passband, stop = interp_response()
    print(f"Interpolator prototype: passband deviation {passband:.2e}, image attenuation {-stop:.1f} dB")
    print()
    rows, missed = targets(rng, CHOSEN, args.cycles, [(3, 0.0), (11, 2.1e6)])
    print_table(
        "Targets at the chosen widths",
        ["Roll-off", "Symbol rate (MBd)", "Carrier (MHz)", "Added error in band (dB against 14-bit quantization)",
         "Worst other bin (dBc)"],
        rows,
        ["{}", "{:.2f}", "{:.3f}", "{:.1f}", "{:.1f}"],
    )
    if missed:
        print("target missed")
        sys.exit(1)


if __name__ == "__main__":
    main()
