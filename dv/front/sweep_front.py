#!/usr/bin/env python3
"""Word-length sweep of the fine mixer and matched filter against double precision.

Prints reStructuredText tables of maximum absolute and RMS error for each
multiplier, one operand width varied at a time around the chosen point.
"""
import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[2] / "rtl" / "demod"))
import gen_sincos  # noqa: E402

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import sfdr_check  # noqa: E402

BIN_W = 24
DEMOD_W = 18
MF_TAPS = 33
MF_FRAC_W = 16
CHOSEN = {"index_w": gen_sincos.INDEX_W, "frac_w": gen_sincos.FRAC_W, "sin_w": gen_sincos.SIN_W}


def sincos(phase, index_w, frac_w, sin_w, phase_w=32):
    """Bit-exact model of the interpolated quarter-wave table."""
    amplitude = (1 << (sin_w - 1)) - 1
    values, deltas = gen_sincos.table(index_w, amplitude)
    values = np.array(values, dtype=np.int64)
    deltas = np.array(deltas, dtype=np.int64)
    word = phase >> (phase_w - 2 - index_w - frac_w)
    quadrant = (word >> (index_w + frac_w)) & 3
    index = (word >> frac_w) & ((1 << index_w) - 1)
    frac = word & ((1 << frac_w) - 1)

    def look(i, f):
        return values[i] + ((deltas[i] * (2 * f + 1) + (1 << frac_w)) >> (frac_w + 1))

    direct = look(index, frac)
    mirror = look((1 << index_w) - 1 - index, (1 << frac_w) - 1 - frac)
    sin = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [direct, mirror, -direct], -mirror)
    cos = np.select([quadrant == 0, quadrant == 1, quadrant == 2], [mirror, -direct, -mirror], direct)
    return sin, cos, amplitude


def round_shift(value, shift):
    return (value + (1 << (shift - 1))) >> shift


def saturate(value, width):
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def scores(error):
    error = np.abs(np.asarray(error, dtype=float))
    return error.max(), math.sqrt(np.mean(error**2))


def table_rows(rng):
    """Sine table alone: error in LSB of the 18-bit output and SFDR."""
    n = 1 << 16
    phase = (0x01234567 + 0x00512F37 * np.arange(n, dtype=np.int64)) & 0xFFFFFFFF
    rows = []
    cases = [(w, CHOSEN["frac_w"], CHOSEN["sin_w"]) for w in (6, 7, 8, 9)]
    cases += [(CHOSEN["index_w"], w, CHOSEN["sin_w"]) for w in (6, 8, 12)]
    cases += [(CHOSEN["index_w"], CHOSEN["frac_w"], w) for w in (14, 16, 20)]
    for index_w, frac_w, sin_w in cases:
        sin, cos, amplitude = sincos(phase, index_w, frac_w, sin_w)
        word = phase >> (32 - 2 - index_w - frac_w)
        angle = 2 * np.pi * (word + 0.5) / 2 ** (2 + index_w + frac_w)
        scale = 2.0 ** (DEMOD_W - 1) / (amplitude + 1)
        error = np.concatenate([sin - amplitude * np.sin(angle), cos - amplitude * np.cos(angle)])
        worst, rms = scores(error * scale)
        rows.append(
            (index_w, frac_w, sin_w, worst, rms, sfdr_check.sfdr(cos + 1j * sin.astype(float)))
        )
    return rows


def mixer_rows(rng):
    """Sample times sine and cosine, rounded to DemodW; error in output LSB."""
    n = 200_000
    radius = (1 << (BIN_W - 1)) * np.sqrt(rng.uniform(0, 1, n)) * 0.999
    angle = rng.uniform(0, 2 * np.pi, n)
    x_re = np.round(radius * np.cos(angle)).astype(np.int64)
    x_im = np.round(radius * np.sin(angle)).astype(np.int64)
    phase = rng.integers(0, 1 << 32, n, dtype=np.int64)
    ideal = (x_re + 1j * x_im) * np.exp(-2j * np.pi * phase / 2**32) / 2 ** (BIN_W - DEMOD_W)

    rows = []
    cases = [(BIN_W, w) for w in (14, 16, 17, 18, 20)]
    cases += [(w, CHOSEN["sin_w"]) for w in (18, 20, 22)]
    for sample_w, sin_w in cases:
        sin, cos, _ = sincos(phase, CHOSEN["index_w"], CHOSEN["frac_w"], sin_w)
        drop = BIN_W - sample_w
        s_re = (x_re >> drop) << drop
        s_im = (x_im >> drop) << drop
        shift = (sin_w - 1) + (BIN_W - DEMOD_W)
        y_re = saturate(round_shift(s_re * cos + s_im * sin, shift), DEMOD_W)
        y_im = saturate(round_shift(s_im * cos - s_re * sin, shift), DEMOD_W)
        error = np.concatenate([y_re - ideal.real, y_im - ideal.imag])
        rows.append((sample_w, sin_w) + scores(error))
    return rows


def rrc(alpha, sps, taps=MF_TAPS):
    t = (np.arange(taps) - (taps - 1) / 2) / sps
    h = np.zeros(taps)
    for i, ti in enumerate(t):
        if abs(ti) < 1e-12:
            h[i] = 1 - alpha + 4 * alpha / np.pi
        elif abs(abs(ti) - 1 / (4 * alpha)) < 1e-9:
            h[i] = alpha / np.sqrt(2) * (
                (1 + 2 / np.pi) * np.sin(np.pi / (4 * alpha)) + (1 - 2 / np.pi) * np.cos(np.pi / (4 * alpha))
            )
        else:
            h[i] = (np.sin(np.pi * ti * (1 - alpha)) + 4 * alpha * ti * np.cos(np.pi * ti * (1 + alpha))) / (
                np.pi * ti * (1 - (4 * alpha * ti) ** 2)
            )
    return h / h.max()


def mf_rows(rng):
    """Coefficient width against the double-precision filter; error in output LSB."""
    n = 40_000
    rows = []
    for coef_w in (12, 14, 16, 18, 20):
        frac_w = coef_w - 2
        worst_all, sq, count = 0.0, 0.0, 0
        for alpha in (0.25, 0.35):
            for sps in (4.17, 8.33, 16.67):
                h = rrc(alpha, sps)
                h_q = np.round(h * 2**frac_w).astype(np.int64)
                # complex Gaussian input scaled so the output sits near -12 dBFS
                gain = np.sqrt(np.sum(h**2))
                sigma = 2 ** (DEMOD_W - 1) / 4 / gain / np.sqrt(2)
                x = np.round(rng.normal(0, sigma, (2, n))).astype(np.int64)
                x = saturate(x, DEMOD_W)
                for part in x:
                    ideal = np.convolve(part.astype(float), h)[MF_TAPS - 1 : n]
                    acc = np.convolve(part, h_q)[MF_TAPS - 1 : n]
                    fixed = round_shift(acc, frac_w) if frac_w > 0 else acc
                    keep = np.abs(ideal) < 2 ** (DEMOD_W - 1) - 2
                    error = fixed[keep] - ideal[keep]
                    worst, rms = scores(error)
                    worst_all = max(worst_all, worst)
                    sq += rms**2 * keep.sum()
                    count += keep.sum()
        rows.append((coef_w, frac_w, worst_all, math.sqrt(sq / count)))
    return rows


def rst_table(header, rows, formats):
    cells = [header] + [[f.format(v) for f, v in zip(formats, row)] for row in rows]
    widths = [max(len(r[i]) for r in cells) for i in range(len(header))]
    rule = " ".join("=" * w for w in widths)
    lines = [rule, " ".join(c.ljust(w) for c, w in zip(header, widths)).rstrip(), rule]
    lines += [" ".join(c.ljust(w) for c, w in zip(r, widths)).rstrip() for r in cells[1:]]
    lines.append(rule)
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    print("Sine table")
    print()
    print(
        rst_table(
            ["index bits", "fraction bits", "output bits", "max error (LSB)", "RMS error (LSB)", "SFDR (dBc)"],
            table_rows(rng),
            ["{}", "{}", "{}", "{:.2f}", "{:.3f}", "{:.1f}"],
        )
    )
    print()
    print("Mixer multiplier")
    print()
    print(
        rst_table(
            ["sample bits", "sine bits", "max error (LSB)", "RMS error (LSB)"],
            mixer_rows(rng),
            ["{}", "{}", "{:.2f}", "{:.3f}"],
        )
    )
    print()
    print("Matched-filter multipliers")
    print()
    print(
        rst_table(
            ["coefficient bits", "fraction bits", "max error (LSB)", "RMS error (LSB)"],
            mf_rows(rng),
            ["{}", "{}", "{:.2f}", "{:.3f}"],
        )
    )


if __name__ == "__main__":
    main()
